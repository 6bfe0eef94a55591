#!/usr/bin/env python3
"""Line and branch coverage of the RTL from the suites run on Verilator."""

import argparse
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TARGET_PERCENT = 90.0
FIELD = re.compile("\x01([^\x02]+)\x02([^\x01']*)")


# EXCLUSIONS
def read_exclusions(path):
    """Entries 'FILE:FIRST[-LAST] # reason' or 'FILE function NAME # reason'."""
    entries = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        body, _, reason = line.partition("#")
        if not reason.strip():
            raise SystemExit(f"{path}:{number}: exclusion without a reason")
        words = body.split()
        if len(words) == 3 and words[1] == "function":
            entries.append((words[0], "function", words[2]))
            continue
        match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?", body.strip())
        if not match:
            raise SystemExit(f"{path}:{number}: entry not understood")
        first = int(match.group(2))
        entries.append((match.group(1), "lines", (first, int(match.group(3) or first))))
    return entries


def excluded_lines(entries, root):
    """Map of file to the set of excluded line numbers."""
    lines = defaultdict(set)
    for name, kind, value in entries:
        source = root / name
        if not source.is_file():
            raise SystemExit(f"coverage exclusion names a missing file: {name}")
        if kind == "lines":
            lines[name].update(range(value[0], value[1] + 1))
            continue
        text = source.read_text().splitlines()
        start = next((i for i, t in enumerate(text, 1)
                      if re.search(r"\bfunction\b.*\b" + re.escape(value) + r"\s*\(", t)), None)
        if start is None:
            raise SystemExit(f"coverage exclusion: no function {value} in {name}")
        end = next(i for i, t in enumerate(text, 1) if i > start and "endfunction" in t)
        lines[name].update(range(start, end + 1))
    return lines


# COVERAGE DATA
def read_points(paths):
    """Sum each coverage point over instances and runs."""
    points = defaultdict(int)
    for path in paths:
        for line in path.read_text(errors="replace").splitlines():
            if not line.startswith("C '"):
                continue
            key_text, _, count = line[2:].rpartition("' ")
            fields = dict(FIELD.findall(key_text))
            key = (fields.get("f"), int(fields.get("l", 0)), fields.get("n"), fields.get("t"),
                   fields.get("o"), fields.get("S", fields.get("l")))
            points[key] += int(count)
    return points


def in_scope(relative):
    parts = Path(relative).parts
    return (len(parts) == 2 and parts[0] == "rtl" and relative.endswith(".sv")
            and not relative.endswith("_pkg.sv"))


def span(text):
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def summarize(points, root, excluded):
    files = defaultdict(lambda: {"lines": defaultdict(int), "branches": {}})
    for (name, line, column, kind, _, lines), count in points.items():
        path = Path(name)
        try:
            relative = str(path.resolve().relative_to(root))
        except ValueError:
            relative = str(path)
        if not in_scope(relative):
            continue
        record = files[relative]
        if kind == "line":
            for number in span(lines):
                if number not in excluded[relative]:
                    record["lines"][number] = max(record["lines"][number], count)
        elif kind == "branch" and line not in excluded[relative]:
            record["branches"][(line, column)] = count
    return files


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("suites", nargs="*")
    parser.add_argument("--exclusions", type=Path, default=ROOT / "lint" / "coverage.waivers")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "coverage")
    parser.add_argument("-j", "--jobs", type=int, default=1)
    args = parser.parse_args()

    excluded = excluded_lines(read_exclusions(args.exclusions), ROOT)

    if args.build.exists():
        shutil.rmtree(args.build)
    args.build.mkdir(parents=True)
    command = [sys.executable, str(ROOT / "tools" / "simrun.py"), "--sim", "verilator",
               "--coverage", "--build", str(args.build), "-j", str(args.jobs)] + args.suites
    tests_ok = subprocess.run(command, stdin=subprocess.DEVNULL).returncode == 0

    data = sorted(args.build.glob("*-verilator-cov/**/coverage.dat"))
    if not data:
        print("error: no coverage data was written")
        print("0 passed, 2 failed")
        return 1
    if shutil.which("verilator_coverage"):
        subprocess.run(["verilator_coverage", "--write", str(args.build / "merged.dat")]
                       + [str(d) for d in data], check=True, stdout=subprocess.DEVNULL)
        subprocess.run(["verilator_coverage", "--annotate", str(args.build / "annotated"),
                        str(args.build / "merged.dat")], check=True,
                       stdout=subprocess.DEVNULL)

    files = summarize(read_points(data), ROOT, excluded)
    if not files:
        print("error: no RTL file in scope has coverage points")
        print("0 passed, 2 failed")
        return 1

    rows = []
    total = {"lines": [0, 0], "branches": [0, 0]}
    for name in sorted(files):
        record = files[name]
        counts = {}
        for kind in ("lines", "branches"):
            hit = sum(1 for c in record[kind].values() if c > 0)
            counts[kind] = (hit, len(record[kind]))
            total[kind][0] += hit
            total[kind][1] += len(record[kind])
        rows.append((name, counts))

    def percent(hit, count):
        return 100.0 * hit / count if count else 100.0

    report = [f"{'file':40s} {'lines':>16s} {'branches':>16s}"]
    for name, counts in rows:
        cells = [f"{percent(*counts[k]):6.1f}% {counts[k][0]:4d}/{counts[k][1]:<4d}"
                 for k in ("lines", "branches")]
        report.append(f"{name:40s} {cells[0]:>16s} {cells[1]:>16s}")
    line_percent = percent(*total["lines"])
    branch_percent = percent(*total["branches"])
    report.append(f"{'total':40s} {line_percent:6.1f}% {total['lines'][0]:4d}/"
                  f"{total['lines'][1]:<4d} {branch_percent:6.1f}% {total['branches'][0]:4d}/"
                  f"{total['branches'][1]:<4d}")
    (args.build / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))

    # An RTL file that no suite reached has no points at all, so it is listed
    # apart and fails a run over every suite.
    unreached = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "rtl").glob("*.sv")
                       if in_scope(str(p.relative_to(ROOT)))
                       and str(p.relative_to(ROOT)) not in files)
    for name in unreached:
        print(f"{name}: no coverage points, no suite reached it")

    checks = []
    for label, value in (("line coverage", line_percent), ("branch coverage", branch_percent)):
        ok = value >= TARGET_PERCENT
        checks.append(ok)
        print(f"{label}: {value:.1f}% against {TARGET_PERCENT:.0f}%: {'met' if ok else 'MISSED'}")
    if not args.suites:
        checks.append(not unreached)
        print(f"RTL files no suite reached: {len(unreached)}")
    passed = sum(checks)
    if not tests_ok:
        print("error: a suite failed or could not run under coverage")
    failed = len(checks) - passed + (0 if tests_ok else 1)
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
