#!/usr/bin/env python3
"""Run every SymbiYosys job in formal/ and accept only PASS."""

import argparse
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DEFAULT_DEPTH = 20  # used by sby when a job sets none
TIMEOUT_S = 1200


def job_settings(path):
    """Mode and depth from the job's [options] section, per task where given."""
    mode, depth, section, unbounded = None, None, None, False
    for line in path.read_text().splitlines():
        header = re.match(r"\s*\[(\w+)", line)
        if header:
            section = header.group(1)
            continue
        if section == "engines" and re.match(r"\s*abc\s+pdr\b", line):
            unbounded = True
        if section != "options":
            continue
        words = line.split(":", 1)[-1].split()
        if len(words) == 2 and words[0] == "mode":
            mode = words[1]
        elif len(words) == 2 and words[0] == "depth":
            depth = words[1] if depth is None else f"{depth}/{words[1]}"
    if unbounded and mode == "prove":
        return mode, "unbounded (pdr)"
    return mode or "?", depth or str(DEFAULT_DEPTH)


def run_job(path, build):
    work = build / path.stem
    if work.exists():
        shutil.rmtree(work)
    command = ["sby", "-f", "-d", str(work), path.name]
    try:
        done = subprocess.run(command, cwd=path.parent, capture_output=True, text=True,
                              timeout=TIMEOUT_S, stdin=subprocess.DEVNULL)
        output = done.stdout + done.stderr
        code = done.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") if isinstance(
            expired.stdout, bytes) else (expired.stdout or "")
        code = None
    build.mkdir(parents=True, exist_ok=True)
    (build / f"{path.stem}.log").write_text(output)
    statuses = re.findall(r"DONE \((\w+), rc=(\d+)\)", output)
    if code is None:
        return "TIMEOUT"
    if not statuses:
        return "ERROR"
    results = {status for status, _ in statuses}
    if code == 0 and results == {"PASS"}:
        return "PASS"
    return ",".join(sorted(results - {"PASS"})) or f"ERROR rc={code}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("jobs", nargs="*", type=Path)
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "formal")
    parser.add_argument("-j", "--parallel", type=int, default=1)
    args = parser.parse_args()

    jobs = [p.resolve() for p in args.jobs] or sorted((ROOT / "formal").glob("*.sby"))
    if shutil.which("sby") is None:
        print("error: sby not found")
        print("0 passed, 1 failed")
        return 1
    if not jobs:
        print("error: no formal/*.sby job to run")
        print("0 passed, 1 failed")
        return 1

    build = args.build.resolve()
    with ThreadPoolExecutor(max_workers=max(1, args.parallel)) as pool:
        results = list(pool.map(lambda job: run_job(job, build), jobs))

    passed = 0
    for job, result in zip(jobs, results):
        mode, depth = job_settings(job)
        print(f"{job.stem}: {result} (mode {mode}, depth {depth}), log in "
              f"{build / (job.stem + '.log')}")
        passed += result == "PASS"
    print(f"{passed} passed, {len(jobs) - passed} failed")
    return 0 if passed == len(jobs) else 1


if __name__ == "__main__":
    sys.exit(main())
