#!/usr/bin/env python3
"""Synthesize one top at the slow corner and report cells, area and timing by unit."""

import argparse
import os
import re
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from filelist import FileList, FileListError  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
TIMEOUT_S = 3 * 3600


def fail(message):
    print(f"error: {message}")
    print("0 passed, 1 failed")
    return 1


# REPORTS
def module_cells(path):
    """Cells and area of each module's own logic, from the cell usage report."""
    cells = {}
    module = None
    for line in path.read_text().splitlines():
        header = re.match(r"=== (.+?) ===", line)
        if header:
            # The closing "design hierarchy" section sums the whole design.
            name = header.group(1)
            module = None if " " in name else name
            continue
        total = re.match(r"\s*(\d+)\s+([\d.]+)\s+cells\s*$", line)
        if module and total:
            cells[module] = (int(total.group(1)), float(total.group(2)))
    return cells


def module_children(netlist, modules):
    """Instances of kept modules inside each module of the netlist."""
    children = defaultdict(lambda: defaultdict(int))
    current = None
    instance = re.compile(r"^\s*(\S+)\s+(?:#\(.*?\)\s*)?\\?\S+\s*\(")
    with open(netlist) as text:
        for line in text:
            header = re.match(r"module\s+(\S+?)\s*\(", line)
            if header:
                current = header.group(1)
                continue
            if current is None:
                continue
            match = instance.match(line)
            if match and match.group(1) in modules:
                children[current][match.group(1)] += 1
    return children


def unit_totals(top, cells, children):
    """Cells and area of each instance below the top, its own subtree included."""
    def subtree(module):
        count, area = cells.get(module, (0, 0.0))
        for child, copies in children[module].items():
            child_count, child_area = subtree(child)
            count += copies * child_count
            area += copies * child_area
        return count, area

    rows = [(top, "(own logic)", 1) + cells.get(top, (0, 0.0))]
    for child, copies in sorted(children[top].items()):
        rows.append((child, "", copies) + tuple(copies * v for v in subtree(child)))
    return rows


def layout_estimate(log):
    """The slack by the estimate of the layout, as the synthesis log states it."""
    for line in log.splitlines():
        if "[FLOW-040]" not in line:
            continue
        met = re.search(r"clock of ([\d.]+) ps is met with ([\d.]+) ps to spare", line)
        if met:
            return float(met.group(2)), line
        missed = re.search(r"missed by ([\d.]+) ps", line)
        if missed:
            return -float(missed.group(1)), line
        return None, line
    return None, None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--filelist", type=Path, default=ROOT / "rtl" / "swr_default.f")
    parser.add_argument("--top", default=None, help="the file list's top when not given")
    parser.add_argument("--sdc", type=Path, default=ROOT / "syn" / "swr_top.sdc")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "synth")
    parser.add_argument("--extra", nargs="*", default=[], help="sources beyond the list")
    parser.add_argument("-j", "--threads", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--layout", action="store_true",
                        help="a provable netlist for layout, with the stages for the check")
    args = parser.parse_args()

    if "FLOW_HOME" not in os.environ:
        return fail("FLOW_HOME is not set, so the platform libraries cannot be found")
    try:
        flist = FileList(args.filelist.resolve(), ROOT)
    except FileListError as error:
        return fail(str(error))
    top = args.top or flist.top
    files = flist.design_files() + [ROOT / e for e in args.extra]
    missing = [str(f) for f in files if not f.is_file()]
    if missing:
        return fail(f"missing sources {missing}")
    if top not in flist.modules() and not args.extra:
        return fail(f"{top} is in no file of {args.filelist.name}")
    options = [f"-D{d}" for d in flist.defines]
    if top == flist.top:
        options += flist.parameters

    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    command = ["gatesyn", str(ROOT / "tools" / "synth.tcl"), top, str(build),
               str(args.sdc.resolve()), str(args.threads), " ".join(options) or "-",
               "layout" if args.layout else "report"]
    command += [str(f) for f in files]
    log_path = build / "synth.log"
    print("synthesis: " + " ".join(command[:8]) + f" ... ({len(files)} files)", flush=True)
    start = time.monotonic()
    try:
        done = subprocess.run(command, cwd=ROOT, capture_output=True, text=True,
                              timeout=TIMEOUT_S, stdin=subprocess.DEVNULL)
    except FileNotFoundError:
        return fail("gatesyn not found")
    except subprocess.TimeoutExpired:
        return fail(f"synthesis ran past {TIMEOUT_S} s")
    wall = time.monotonic() - start
    log = done.stdout + done.stderr
    log_path.write_text(log)
    if done.returncode != 0:
        print("\n".join(log.splitlines()[-20:]))
        return fail(f"synthesis exited with {done.returncode}, see {log_path}")

    # SUMMARY
    try:
        results = dict(line.split(maxsplit=1) for line in
                       (build / "results.txt").read_text().splitlines()
                       if line and not line.startswith("#") and len(line.split()) >= 2)
        cells = module_cells(build / "cell_usage.txt")
        children = module_children(build / f"{top}.v", set(cells))
        wns = float((build / "wns.txt").read_text().split()[-1])
        unit_slack = [line.split(maxsplit=2) for line in
                      (build / "unit_slack.txt").read_text().splitlines() if line]
        groups = [line.split(maxsplit=1) for line in
                  (build / "groups.txt").read_text().splitlines() if line]
    except (OSError, ValueError, IndexError) as error:
        return fail(f"a synthesis report could not be read: {error}")
    estimate, estimate_line = layout_estimate(log)
    if estimate is None:
        return fail(f"no layout estimate in {log_path}: {estimate_line}")
    warnings = [line for line in log.splitlines() if line.startswith("Warning:")]

    lines = [f"top {top}, clock 2083 ps, slow corner (SS, RVT)", "",
             f"{'unit':32s} {'instances':>9s} {'cells':>9s} {'area um2':>11s}"]
    for module, note, copies, count, area in unit_totals(top, cells, children):
        lines.append(f"{module + ' ' + note:32s} {copies:9d} {count:9d} {area:11.1f}")
    lines += ["", "worst endpoint by instance (ideal clocks, wires by fan-out)",
              f"{'instance':16s} {'slack ps':>9s}  endpoint"]
    for instance, slack, endpoint in sorted(unit_slack, key=lambda row: float(row[1])):
        lines.append(f"{instance:16s} {float(slack):9.1f}  {endpoint}")
    lines += ["", "twenty worst endpoint groups (same timing)",
              f"{'slack ps':>9s}  endpoints"]
    lines += [f"{float(slack):9.1f}  {group}" for slack, group in groups]
    lines += ["", f"cells {results.get('cells', '?')}, registers "
              f"{results.get('registers', '?')}, area {results.get('area', '?')} um2",
              f"worst slack by the layout estimate: {estimate:.1f} ps",
              f"worst slack with ideal clocks and unbuffered nets (WNS): {wns:.1f} ps",
              f"twenty worst paths: {build / 'paths.txt'}",
              f"run time {wall:.0f} s, CPU {results.get('cpu', '?')}, "
              f"peak {results.get('peak', 'memory ?')}",
              f"warnings in the log: {len(warnings)}"]
    lines += ["  " + w for w in warnings[:20]]
    (build / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))

    met = estimate >= 0
    print(f"timing at 2083 ps: {'met' if met else 'MISSED'}")
    print(f"{int(met)} passed, {int(not met)} failed")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
