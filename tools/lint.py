#!/usr/bin/env python3
"""Lint each shipped build with Verilator and slang, and elaborate it in synthesis."""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from filelist import FileList, FileListError  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
TIMEOUT_S = 600


# WAIVERS
def verilator_waivers(path):
    """Every lint_off line needs a reason in a comment on it or just above it."""
    lines = path.read_text().splitlines()
    if not lines or lines[0].strip() != "`verilator_config":
        raise FileListError(f"{path}: must start with `verilator_config")
    for number, line in enumerate(lines, 1):
        if not line.strip().startswith("lint_off"):
            continue
        inline = "//" in line and line.split("//", 1)[1].strip()
        above = number > 1 and lines[number - 2].strip().startswith("//") \
            and lines[number - 2].strip("/ ").strip()
        if not (inline or above):
            raise FileListError(f"{path}:{number}: waiver without a reason")


def option_waivers(path):
    """One option a line, then '#' and the reason."""
    options = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        option, _, reason = line.partition("#")
        if not reason.strip():
            raise FileListError(f"{path}:{number}: waiver without a reason")
        options += option.split()
    return options


# STEPS
def run(command, label):
    if shutil.which(str(command[0])) is None:
        print(f"[{label}] error: {command[0]} not found")
        return False, ""
    try:
        done = subprocess.run([str(c) for c in command], cwd=ROOT, capture_output=True,
                              text=True, timeout=TIMEOUT_S, stdin=subprocess.DEVNULL)
    except subprocess.TimeoutExpired:
        print(f"[{label}] error: timed out after {TIMEOUT_S} s")
        return False, ""
    output = done.stdout + done.stderr
    if done.returncode != 0:
        print(f"[{label}] " + " ".join(str(c) for c in command), flush=True)
    return done.returncode == 0, output


def relative(paths):
    return [str(p.relative_to(ROOT)) if p.is_absolute() else str(p) for p in paths]


def verilator(flist, top, with_parameters):
    command = ["verilator", "--lint-only", "-Wall", "--top-module", top,
               "lint/verilator.vlt"]
    command += [f"-D{d}" for d in flist.defines] + [f"-I{i}" for i in flist.includes]
    if with_parameters:
        command += flist.parameters
    command += relative(flist.files)
    ok, output = run(command, "verilator")
    findings = [line for line in output.splitlines() if line.startswith("%")]
    for line in findings:
        print("  " + line)
    return ok and not findings


def slang(flist, top, with_parameters, waivers):
    command = ["slang", "--top", top, "--error-limit", "0"] + waivers
    command += [f"-D{d}" for d in flist.defines] + [f"-I{i}" for i in flist.includes]
    if with_parameters:
        command += flist.parameters
    command += relative(flist.files)
    ok, output = run(command, "slang")
    summary = re.search(r"Build (succeeded|failed): (\d+) errors?, (\d+) warnings?", output)
    for line in output.splitlines():
        if ": warning:" in line or ": error:" in line:
            print("  " + line)
    if summary is None:
        print("[slang] error: no build summary in the output")
        return False
    return ok and summary.group(1) == "succeeded" and summary.group(2) == "0" \
        and summary.group(3) == "0"


def elaborate(flist, tops, with_parameters):
    """Synthesis reads the design under the chip rules with latches refused.

    Errors and warnings both fail the step. A warning such as a read past the
    end of an array (SV-276) or an unknown value carried into two-state logic
    (SV-217) makes simulation and the netlist disagree.
    """
    command = ["gatesyn", "lint", "--rules", "chip", "--no-latches"]
    for top in tops:
        command += ["--top", top]
    for model in relative(flist.macro_models()):
        command += ["--ours", model]
    command += [f"-D{d}" for d in flist.defines] + [f"-I{i}" for i in flist.includes]
    if with_parameters:
        command += flist.parameters
    command += relative(flist.design_files())
    ok, output = run(command, "elab")
    errors, warnings = [], []
    for line in output.splitlines():
        if re.match(r"(Error|ERROR): ", line):
            errors.append(line)
        elif re.match(r"Warning: ", line):
            warnings.append(line)
    for line in errors + warnings:
        print("  " + line)
    if warnings:
        print(f"  {len(warnings)} warning{'' if len(warnings) == 1 else 's'}")
    if not ok and not errors:
        print(output)
    return ok and not errors and not warnings


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("filelists", nargs="+", type=Path)
    parser.add_argument("--step", choices=("lint", "elab"), default="lint")
    args = parser.parse_args()

    failed = passed = 0
    try:
        if args.step == "lint":
            verilator_waivers(ROOT / "lint" / "verilator.vlt")
            slang_waivers = option_waivers(ROOT / "lint" / "slang.waivers")
        lists = [FileList(ROOT / f if not f.is_absolute() else f, ROOT) for f in args.filelists]
    except FileListError as error:
        print(f"error: {error}")
        print("0 passed, 1 failed")
        return 1

    for flist in lists:
        try:
            tops, complete = flist.tops()
        except FileListError as error:
            print(f"error: {error}")
            failed += 1
            continue
        name = flist.path.name
        if not complete:
            print(f"{name}: {flist.top} is not listed yet, so each unplaced module is its own "
                  f"top ({', '.join(tops)}) and the list's parameters are not applied")
        if args.step == "lint":
            for top in tops:
                for label, check in (("verilator", lambda: verilator(flist, top, complete)),
                                     ("slang", lambda: slang(flist, top, complete,
                                                             slang_waivers))):
                    ok = check()
                    print(f"{name} {top} {label}: {'clean' if ok else 'FAILED'}")
                    passed, failed = passed + ok, failed + (not ok)
        else:
            ok = elaborate(flist, tops, complete)
            print(f"{name} {' '.join(tops)} elab: {'clean' if ok else 'FAILED'}")
            passed, failed = passed + ok, failed + (not ok)

    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
