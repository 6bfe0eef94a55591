#!/usr/bin/env python3
"""Lay out every unit of the top: synthesis, the ORFS flow on laypnr, checks and equivalence."""

import argparse
import json
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
CONFIG = ROOT / "pnr" / "config.mk"
TOP_RTL = ROOT / "rtl" / "swr_top.sv"
FLOW_TIMEOUT_S = 4 * 3600
SYNTH_TIMEOUT_S = 2 * 3600
EQUIV_TIMEOUT_S = 3 * 3600
MACRO = re.compile(r"^\s*(fakeram7_\d+x\d+|fakeregfile_\d+x\d+)\s", re.MULTILINE)
SLACKS = ("setup_slack_WC", "hold_slack_WC", "setup_slack_BC", "hold_slack_BC")


def top_units():
    """Module names that the top instantiates, in the order of its text."""
    units = []
    for match in re.finditer(r"^\s*(swr_\w+)\s+(?:#\(|u_\w+\s*\()", TOP_RTL.read_text(),
                             re.MULTILINE):
        if match.group(1) not in units:
            units.append(match.group(1))
    return units


def run(command, log, cwd, timeout, env=None):
    """Run a command into a log; the exit code, or None after a time-out."""
    with open(log, "w") as out:
        try:
            done = subprocess.run(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout, env=env, stdin=subprocess.DEVNULL)
        except subprocess.TimeoutExpired:
            return None
        except FileNotFoundError as error:
            out.write(f"error: {error}\n")
            return 127
    return done.returncode


def tail(path, lines=15):
    try:
        return "\n".join(Path(path).read_text(errors="replace").splitlines()[-lines:])
    except OSError:
        return f"({path} missing)"


# REPORTS
def flow_folder(flow_dir, kind, unit):
    """A folder of the flow's run: logs, reports or results."""
    return flow_dir / kind / "asap7" / unit / "base"


def read_metrics(path):
    return json.loads(Path(path).read_text())


def read_checks(path):
    """The figures that pnr/checks.tcl writes, one name and value a line."""
    figures = {"unrouted_net": []}
    for line in Path(path).read_text().splitlines():
        words = line.split()
        if len(words) != 2:
            raise ValueError(f"unparsed line in {path}: {line!r}")
        if words[0] == "unrouted_net":
            figures["unrouted_net"].append(words[1])
        else:
            figures[words[0]] = float(words[1])
    return figures


def route_drc(route):
    """The violation count in detailed route's metrics; raises when it lacks one."""
    if "detailedroute__route__drc_errors" not in route:
        raise ValueError("the route metrics lack the DRC count")
    return int(route["detailedroute__route__drc_errors"])


def judge(result, flow_dir, unit):
    """Fill in the layout figures and the verdict of each requirement."""
    logs = flow_folder(flow_dir, "logs", unit)
    route = read_metrics(logs / "5_2_route.json")
    finish = read_metrics(logs / "6_report.json")
    checks = read_checks(flow_folder(flow_dir, "reports", unit) / "layout_checks.txt")
    missing = [name for name in SLACKS + ("signal_nets", "unrouted_nets") if name not in checks]
    if missing:
        raise ValueError(f"layout_checks.txt lacks {missing}")
    drc = route_drc(route)

    result["cells"] = finish.get("finish__design__instance__count__stdcell")
    result["macros"] = finish.get("finish__design__instance__count__macros")
    result["utilization"] = finish.get("finish__design__instance__utilization")
    result["drc"] = drc
    result["antenna_nets"] = int(route.get("detailedroute__antenna__violating__nets", -1))
    result["nets"] = int(checks["signal_nets"])
    result["unrouted"] = int(checks["unrouted_nets"])
    result["unrouted_examples"] = checks["unrouted_net"]
    for name in SLACKS:
        result[name] = checks[name]
    result["max_slew_violations"] = finish.get("finish__timing__drv__max_slew")
    result["max_cap_violations"] = finish.get("finish__timing__drv__max_cap")

    misses = []
    if result["unrouted"]:
        misses.append(f"{result['unrouted']} unrouted nets")
    if result["drc"]:
        misses.append(f"{result['drc']} router DRC violations")
    for name in SLACKS:
        if checks[name] < 0:
            misses.append(f"{name} {checks[name]:.1f} ps")
    return misses


# ONE UNIT
def lay_out(unit, args):
    build = args.build / unit
    build.mkdir(parents=True, exist_ok=True)
    result = {"unit": unit, "passed": False, "misses": []}
    start = time.monotonic()

    # Synthesis
    synth_dir = build / "synth"
    netlist = synth_dir / f"{unit}.v"
    if not args.reuse_synth or not netlist.is_file():
        if synth_dir.exists():
            shutil.rmtree(synth_dir)
        code = run([sys.executable, str(ROOT / "tools" / "synth.py"), "--top", unit,
                    "--build", str(synth_dir), "-j", str(args.threads), "--layout"],
                   build / "synth.log", ROOT, SYNTH_TIMEOUT_S)
        # synth.py also fails on a missed layout estimate; the layout decides then.
        if code is None or not netlist.is_file():
            result["misses"].append(f"synthesis failed ({'time-out' if code is None else code})")
            return result
    macros = sorted(set(MACRO.findall(netlist.read_text())))
    result["macro_kinds"] = macros

    # Flow
    flow_dir = build / "flow"
    if flow_dir.exists():
        shutil.rmtree(flow_dir)
    flow_dir.mkdir(parents=True)
    command = ["make", "-f", os.path.join(os.environ["FLOW_HOME"], "Makefile"),
               f"DESIGN_CONFIG={CONFIG}", f"UNIT={unit}", f"NETLIST={netlist}",
               f"MACROS={' '.join(macros)}", f"WORK_HOME={flow_dir}",
               f"OPENROAD_EXE={shutil.which('laypnr') or 'laypnr'}",
               f"NUM_CORES={args.threads}"]
    code = run(command, build / "flow.log", flow_dir, FLOW_TIMEOUT_S)
    result["flow_s"] = round(time.monotonic() - start)
    if code != 0:
        result["misses"].append(f"flow {'timed out' if code is None else f'exited {code}'}")
        result["log_tail"] = tail(build / "flow.log")
        # A flow that stops after detailed route still tells how far it got.
        try:
            result["drc"] = route_drc(read_metrics(
                flow_folder(flow_dir, "logs", unit) / "5_2_route.json"))
        except (OSError, ValueError):
            pass
        else:
            if result["drc"]:
                result["misses"].append(f"{result['drc']} router DRC violations")
        return result
    try:
        result["misses"] += judge(result, flow_dir, unit)
    except (OSError, ValueError, KeyError) as error:
        result["misses"].append(f"a layout report could not be read: {error}")
        return result

    # Equivalence of the routed netlist
    routed = flow_folder(flow_dir, "results", unit) / "6_final.v"
    if args.no_equiv:
        result["misses"].append("equivalence not run (--no-equiv)")
    else:
        code = run([sys.executable, str(ROOT / "tools" / "equiv.py"), "--top", unit,
                    "--stages", str(synth_dir / "stages"), "--netlist", str(routed),
                    "--build", str(build / "equiv"), "-j", str(args.threads)],
                   build / "equiv.log", ROOT, EQUIV_TIMEOUT_S)
        result["equivalence"] = "proved" if code == 0 else (
            "time-out" if code is None else f"failed ({code})")
        if code != 0:
            result["misses"].append(f"equivalence {result['equivalence']}")
    result["passed"] = not result["misses"]
    result["total_s"] = round(time.monotonic() - start)
    return result


# SUMMARY
def row(result):
    def value(name, form="{:.1f}"):
        figure = result.get(name)
        return "-" if figure is None else form.format(figure)
    return (f"{result['unit']:16s} {value('cells', '{:.0f}'):>8s} {value('macros', '{:.0f}'):>4s} "
            f"{value('setup_slack_WC'):>9s} {value('hold_slack_WC'):>8s} "
            f"{value('setup_slack_BC'):>9s} {value('hold_slack_BC'):>8s} "
            f"{value('drc', '{:d}'):>5s} {value('unrouted', '{:d}'):>8s} "
            f"{result.get('equivalence', '-'):>11s}  {'pass' if result['passed'] else 'FAIL'}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="*", help="units to lay out; every unit of the top if none")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "pnr")
    parser.add_argument("-j", "--jobs", type=int, default=1, help="units laid out at once")
    parser.add_argument("--threads", type=int, default=os.cpu_count() or 2,
                        help="threads of each unit's synthesis and flow")
    parser.add_argument("--reuse-synth", action="store_true",
                        help="keep a unit's netlist from an earlier run")
    parser.add_argument("--no-equiv", action="store_true",
                        help="skip equivalence, which then counts as a miss")
    args = parser.parse_args()

    if "FLOW_HOME" not in os.environ:
        print("error: FLOW_HOME is not set\n0 passed, 1 failed")
        return 1
    known = top_units()
    units = args.units or known
    unknown = [unit for unit in units if unit not in known]
    if unknown:
        print(f"error: {unknown} are not units of the top\n0 passed, 1 failed")
        return 1
    args.build = args.build.resolve()
    args.build.mkdir(parents=True, exist_ok=True)

    print(f"layout of {len(units)} units, {args.jobs} at once with {args.threads} threads each",
          flush=True)
    results = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for result in pool.map(lambda unit: lay_out(unit, args), units):
            print(row(result), flush=True)
            for miss in result["misses"]:
                print(f"  {miss}")
            if "log_tail" in result:
                print("  " + result["log_tail"].replace("\n", "\n  "))
            (args.build / result["unit"] / "result.json").write_text(
                json.dumps(result, indent=1) + "\n")
            results.append(result)

    header = (f"{'unit':16s} {'cells':>8s} {'mac':>4s} {'setup WC':>9s} {'hold WC':>8s} "
              f"{'setup BC':>9s} {'hold BC':>8s} {'DRC':>5s} {'unrouted':>8s} "
              f"{'equivalence':>11s}  verdict")
    lines = ["layout at 2083 ps, slack in ps", header] + [row(r) for r in results]
    for result in results:
        lines += [f"{result['unit']}: {miss}" for miss in result["misses"]]
    (args.build / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines[:2 + len(results)]))
    passed = sum(r["passed"] for r in results)
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
