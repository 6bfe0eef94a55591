#!/usr/bin/env python3
"""Apply mutants to copies of the tree and run each one's catching test."""

import argparse
import json
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from draw import code_part, read_table  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
SKIPPED = {".git", "build"}
PROOF = "proof"


def landed_units(path):
    if not path.is_file():
        return set()
    units = set()
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            units.add(line)
    return units


def split_test(test):
    """'suite/module.test' into the suite and a filter for the runner."""
    if "/" not in test:
        return None, None
    suite, name = test.split("/", 1)
    return suite, name


def run_test(tree, build, suite, name, label):
    """Run one test of a suite in a tree; return the runner's suite outcome."""
    outcome_file = build / f"{label}.json"
    command = [sys.executable, str(ROOT / "tools" / "simrun.py"), "--root", str(tree),
               "--build", str(build), "--json", str(outcome_file), suite]
    if name:
        command += ["--test", f"^{re.escape(name)}$"]
    with open(build / f"{label}.log", "w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    if not outcome_file.is_file():
        return {"status": "error", "problems": ["runner wrote no outcome"]}
    outcome = json.loads(outcome_file.read_text())[0]
    if outcome["status"] in ("pass", "fail") and outcome["passed"] + outcome["failed"] == 0:
        outcome["status"] = "error"
    return outcome


def copy_tree(source, target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for entry in source.iterdir():
        if entry.name in SKIPPED:
            continue
        if entry.is_dir():
            shutil.copytree(entry, target / entry.name,
                            ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))
        else:
            shutil.copy2(entry, target / entry.name)


def baseline(root, build_root, suite, name):
    """The catching test must pass on the unchanged RTL first."""
    label = f"{suite}-{(name or 'all').replace('/', '_')}"
    build = build_root / "baseline" / label
    build.mkdir(parents=True, exist_ok=True)
    return run_test(root, build, suite, name, "baseline")


def run_proof(row, root, result):
    """A row proved equal to the original: its proof must still hold on this tree."""
    proof = row["test"].split("/", 1)[1]
    command = [sys.executable, str(root / "mutants" / "proofs" / "prove.py"), proof]
    done = subprocess.run(command, cwd=root, capture_output=True, text=True,
                          stdin=subprocess.DEVNULL)
    result["status"] = "proved" if done.returncode == 0 else "not-proved"
    result["problems"] = (done.stdout + done.stderr).strip().splitlines()[-3:]
    return result


def run_mutant(row, root, build_root):
    result = {"id": row["id"], "unit": row["unit"], "test": row["test"]}
    suite, name = split_test(row["test"])
    if suite is None:
        result["status"] = "no-test"
        return result
    if suite == PROOF:
        return run_proof(row, root, result)

    tree = build_root / row["id"]
    copy_tree(root, tree / "tree")
    path = tree / "tree" / row["file"]
    if not path.is_file():
        result["status"] = "line-gone"
        return result
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or code_part(lines[index]).strip() != row["old"]:
        result["status"] = "line-gone"
        return result
    original = lines[index]
    indent = original[:len(original) - len(original.lstrip())]
    comment = original.rstrip("\n")[len(code_part(original)):]
    lines[index] = indent + row["new"] + comment + "\n"
    path.write_text("".join(lines))

    outcome = run_test(tree / "tree", tree, suite, name, "run")
    result["status"] = {"fail": "killed", "pass": "survived", "no-build": "no-build",
                        "timeout": "timeout"}.get(outcome["status"], "error")
    result["problems"] = outcome.get("problems", [])
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=ROOT / "mutants" / "table.tsv")
    parser.add_argument("--landed", type=Path, default=ROOT / "mutants" / "landed.txt")
    parser.add_argument("--root", type=Path, default=ROOT, help="tree the mutants copy")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--id", action="append", default=[], help="run only these rows")
    parser.add_argument("-j", "--jobs", type=int, default=1)
    args = parser.parse_args()

    rows = read_table(args.table)
    if args.id:
        selected = [row for row in rows if row["id"] in args.id]
        missing = set(args.id) - {row["id"] for row in selected}
        if missing:
            print(f"error: no rows {sorted(missing)} in {args.table}")
            print("0 passed, 1 failed")
            return 1
    else:
        units = landed_units(args.landed)
        selected = [row for row in rows if row["unit"] in units]
        if not units:
            print(f"no unit is listed in {args.landed}, so no mutant runs yet")
    waived = [row for row in selected if row["status"].startswith("waived")]
    selected = [row for row in selected if not row["status"].startswith("waived")]

    root = args.root.resolve()
    build_root = args.build.resolve()
    build_root.mkdir(parents=True, exist_ok=True)

    tests = sorted({split_test(row["test"]) for row in selected
                    if "/" in row["test"] and split_test(row["test"])[0] != PROOF})
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        clean = dict(zip(tests, pool.map(lambda t: baseline(root, build_root, *t), tests)))
        results = list(pool.map(lambda row: run_mutant(row, root, build_root), selected))

    killed = 0
    for result in results:
        test = split_test(result["test"])
        if result["status"] == "killed" and clean[test]["status"] != "pass":
            result["status"] = "baseline-fails"
        if result["status"] in ("killed", "proved"):
            killed += 1
        print(f"{result['id']}  {result['unit']:8s}  {result['status']:14s}  {result['test']}")
        if result["status"] not in ("killed", "survived", "proved"):
            for problem in result.get("problems", [])[:3]:
                print(f"      {problem}")
    for row in waived:
        print(f"{row['id']}  {row['unit']:8s}  {row['status']}")

    report = build_root / "results.tsv"
    report.write_text("".join(f"{r['id']}\t{r['unit']}\t{r['status']}\t{r['test']}\n"
                              for r in results))
    print(f"{killed} passed, {len(results) - killed} failed")
    return 0 if killed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
