#!/usr/bin/env python3
"""Run the gate-level tests of dv/tests/gate on the synthesized netlist in Poppy."""

import argparse
import os
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SUITE = ROOT / "dv" / "tests" / "gate"
for folder in (SUITE, ROOT / "dv" / "model", ROOT / "dv"):
    sys.path.insert(0, str(folder))

TOPLEVEL = "tb_gate"
CELL_GLOB = "asap7sc7p5t_*_RVT_*.v"
BUILD_TIMEOUT_S = 900
RUN_TIMEOUT_S = 1800


def fail(message):
    print(f"error: {message}")
    print("0 passed, 1 failed")
    return 1


# PROCESS CONTROL
def run_measured(command, cwd, log_path, timeout_s):
    """Run a command in its own process group; return (exit code or None on time-out, seconds, peak MB)."""
    started = time.monotonic()
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(shlex.quote(str(c)) for c in command) + "\n")
        log.flush()
        process = subprocess.Popen([str(c) for c in command], cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        expired = threading.Event()

        def stop():
            expired.set()
            os.killpg(process.pid, signal.SIGKILL)

        timer = threading.Timer(timeout_s, stop)
        timer.start()
        # wait4 gives the peak resident size of the process and of the children it waited for
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
    seconds = time.monotonic() - started
    return (None if expired.is_set() else process.returncode), seconds, usage.ru_maxrss / 1024


def error_lines(log_path, limit=5):
    found = []
    with open(log_path, errors="replace") as text:
        for line in text:
            if "error" in line.lower() or "fault" in line.lower():
                found.append("  " + line.strip())
                if len(found) == limit:
                    break
    return found


# COMMANDS
def sources(netlist, cells):
    """Testbench first, so that it takes the default time scale and not the cell models' own."""
    models = sorted(cells.glob(CELL_GLOB))
    if not models:
        raise FileNotFoundError(f"no cell models {CELL_GLOB} in {cells}")
    macros = sorted((ROOT / "rtl" / "macros").glob("*.sv"))
    if not macros:
        raise FileNotFoundError("no memory macro models in rtl/macros")
    return [SUITE / f"{TOPLEVEL}.sv"] + macros + [netlist] + models


def poppy_command(files, threads, cache, folder):
    # Registers and memories start unknown, and -nospecify leaves the cells'
    # timing checks out, which a zero-delay netlist would trip.
    command = ["poppy", "sim", "--top", TOPLEVEL, "--timescale", "1ns/1ps", "-nospecify",
               "--threads", str(threads), "--build-threads", str(threads), "--cache", str(cache)]
    command += [str(f) for f in files]
    return command + [f"+program={folder / 'program.hex'}", f"+rows={folder / 'rows.hex'}",
                      f"+ready={folder / 'ready.hex'}", f"+log={folder / 'sim.txt'}"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", type=Path, default=ROOT / "build" / "synth" / "swr_top.v")
    parser.add_argument("--cells", type=Path,
                        default=Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms" / "asap7"
                        / "verilog" / "stdcell", help="folder of the platform's cell models")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "gatesim")
    parser.add_argument("--timeout", type=int, default=RUN_TIMEOUT_S, help="seconds per test")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="simulator threads")
    args = parser.parse_args()

    netlist = args.netlist.resolve()
    if not netlist.is_file():
        return fail(f"netlist {netlist} not found")
    if shutil.which("poppy") is None:
        return fail("poppy not found")
    try:
        files = sources(netlist, args.cells)
        import gate_tests
    except (FileNotFoundError, ImportError) as error:
        return fail(str(error))

    build = args.build.resolve()
    if build.exists():
        shutil.rmtree(build)
    build.mkdir(parents=True)
    cache = build / "cache"

    # BUILD
    # The simulator compiles and runs in one call. An empty program builds the
    # image into the cache, so its time is the build and the tests' times are runs.
    empty = build / "build"
    gate_tests.Program().save(empty)
    code, seconds, peak = run_measured(poppy_command(files, args.jobs, cache, empty), empty, empty / "sim.log",
                                       BUILD_TIMEOUT_S)
    rows = [("build", seconds, peak, "")]
    if code != 0 or not gate_tests.Log(empty / "sim.txt").ended():
        what = "timed out" if code is None else f"exit {code}"
        print(f"error: build failed ({what}), see {empty / 'sim.log'}")
        print("\n".join(error_lines(empty / "sim.log")))
        print("0 passed, 1 failed")
        return 1

    # TESTS
    # Each test runs in a simulator of its own, so each starts from unknown state.
    passed = failed = 0
    for name, (prepare, check) in gate_tests.TESTS.items():
        folder = build / name
        prepare(folder)
        code, seconds, peak = run_measured(poppy_command(files, args.jobs, cache, folder), folder,
                                           folder / "sim.log", args.timeout)
        log = gate_tests.Log(folder / "sim.txt")
        try:
            problems, info = check(log)
        except (ValueError, IndexError, KeyError) as error:
            problems, info = [f"unreadable log {folder / 'sim.txt'}: {error!r}"], []
        if code is None:
            problems.insert(0, f"time-out after {args.timeout} s")
        elif code != 0:
            problems.insert(0, f"simulator exit {code}, see {folder / 'sim.log'}")
            problems[1:1] = error_lines(folder / "sim.log")
        cycles = log.of("end")[0][0] if log.ended() else "-"
        rows.append((name, seconds, peak, cycles))
        status = "FAIL" if problems else "PASS"
        print(f"  {status}  gate: {name}")
        for line in info:
            print(f"        {line}")
        for problem in problems[:20]:
            print(f"        {problem}")
        passed += not problems
        failed += bool(problems)

    # SUMMARY
    lines = [f"netlist {netlist} ({netlist.stat().st_size / 1e6:.0f} MB)", f"cell models {args.cells}",
             f"simulator threads {args.jobs}", "", f"{'step':22} {'wall s':>8} {'peak MB':>8} {'cycles':>8}"]
    lines += [f"{step:22} {seconds:8.1f} {peak:8.0f} {cycles:>8}" for step, seconds, peak, cycles in rows]
    (build / "summary.txt").write_text("\n".join(lines) + f"\n\n{passed} passed, {failed} failed\n")
    print("\n".join(lines))
    print(f"gate ({netlist.name}): {passed} passed, {failed} failed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
