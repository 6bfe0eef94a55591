#!/usr/bin/env python3
"""Build and run the cocotb suites under dv/tests on Poppy or Verilator."""

import argparse
import configparser
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from filelist import FileList, FileListError  # noqa: E402

DEFAULT_SEED = 20261220
# Compiler processes per Verilator build. Suites built side by side share the
# cores, because eight large builds at four jobs each stopped with no message.
COMPILE_JOBS = 4
DEFAULT_TIMEOUT_S = 300
BUILD_TIMEOUT_S = 900
SIMULATORS = ("poppy", "verilator")
# Simulator processes at once, over every suite and split test. Set from -j.
RUN_SLOTS = threading.BoundedSemaphore(1)


class SuiteError(Exception):
    pass


# SUITE DESCRIPTION
def read_suite(root, name):
    path = root / "dv" / "tests" / name / "suite.ini"
    if not path.is_file():
        raise SuiteError(f"{path}: no suite.ini")
    parser = configparser.ConfigParser(interpolation=None)
    parser.read(path)
    if "suite" not in parser:
        raise SuiteError(f"{path}: no [suite] section")
    section = parser["suite"]
    known = {"toplevel", "filelist", "sources", "modules", "defines", "parameters",
             "timeout_s", "seed", "includes", "plusargs", "verilator_args", "poppy_args",
             "split_tests"}
    unknown = set(section.keys()) - known
    if unknown:
        raise SuiteError(f"{path}: unknown keys {sorted(unknown)}")
    for key in ("toplevel", "sources", "modules"):
        if not section.get(key, "").strip():
            raise SuiteError(f"{path}: '{key}' is empty")

    # The design comes from a shipped file list, so tests build what lint,
    # elaboration and synthesis read. Its parameters go to the testbench top,
    # which passes them on.
    design, design_defines, design_parameters, design_includes = [], [], [], []
    if section.get("filelist", "").strip():
        try:
            flist = FileList(root / section["filelist"].strip(), root)
        except FileListError as error:
            raise SuiteError(f"{path}: {error}") from error
        design = flist.files
        design_defines = flist.defines
        design_parameters = [p[2:] for p in flist.parameters]
        design_includes = [root / d for d in flist.includes]

    suite = {
        "name": name,
        "dir": path.parent,
        "toplevel": section["toplevel"].strip(),
        "sources": design + [root / s for s in section["sources"].split()],
        "modules": ",".join(section["modules"].replace(",", " ").split()),
        "defines": design_defines + section.get("defines", "").split(),
        "parameters": design_parameters + section.get("parameters", "").split(),
        "includes": design_includes + [root / s for s in section.get("includes", "").split()],
        "plusargs": section.get("plusargs", "").split(),
        "verilator_args": shlex.split(section.get("verilator_args", "")),
        "poppy_args": shlex.split(section.get("poppy_args", "")),
        "timeout_s": int(section.get("timeout_s", str(DEFAULT_TIMEOUT_S))),
        "seed": int(section.get("seed", str(DEFAULT_SEED))),
        "split_tests": section.getboolean("split_tests", fallback=False),
    }
    for source in suite["sources"]:
        if not source.is_file():
            raise SuiteError(f"{path}: source {source} is missing")
    return suite


def discover_tests(suite):
    """Full names of the tests that the suite's modules declare with a decorator.

    A module that takes another suite's tests by a star import runs them under
    that module's name, so those tests are named after it.
    """
    pattern = re.compile(r"@cocotb\.test\b(?:\([^)]*\))?\s*(?:@[^\n]*\n\s*)*"
                         r"async\s+def\s+(\w+)")
    star = re.compile(r"^from\s+(\w+)\s+import\s+\*", re.MULTILINE)
    names = []
    for module in suite["modules"].split(","):
        path = suite["dir"] / f"{module}.py"
        if not path.is_file():
            raise SuiteError(f"{path}: test module missing")
        text = path.read_text()
        names += [f"{module}.{name}" for name in pattern.findall(text)]
        for imported in star.findall(text):
            for other in sorted(suite["dir"].parent.glob(f"*/{imported}.py")):
                names += [f"{imported}.{name}" for name in pattern.findall(other.read_text())]
    if not names:
        raise SuiteError(f"{suite['dir']}: split_tests is set but no test was found")
    return names


def list_suites(root):
    base = root / "dv" / "tests"
    return sorted(p.parent.name for p in base.glob("*/suite.ini"))


# PROCESS CONTROL
def run_logged(command, cwd, env, log_path, timeout_s):
    """Run a command in its own process group; return (exit code, timed out)."""
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(shlex.quote(str(c)) for c in command) + "\n")
        log.flush()
        process = subprocess.Popen([str(c) for c in command], cwd=cwd, env=env,
                                   stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            return process.wait(timeout=timeout_s), False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None, True


def cocotb_environment(suite, build_dir, root, test_filter):
    import cocotb_tools.config as cocotb_config
    from find_libpython import find_libpython

    libpython = find_libpython()
    if libpython is None:
        raise SuiteError("libpython not found for cocotb")
    env = dict(os.environ)
    python_path = [str(suite["dir"]), str(root / "dv" / "model"), str(root / "dv")]
    if env.get("PYTHONPATH"):
        python_path.append(env["PYTHONPATH"])
    env.update({
        "COCOTB_TEST_MODULES": suite["modules"],
        "COCOTB_TOPLEVEL": suite["toplevel"],
        "COCOTB_RANDOM_SEED": str(suite["seed"]),
        "COCOTB_RESULTS_FILE": str(build_dir / "results.xml"),
        "PYGPI_PYTHON_BIN": sys.executable,
        "GPI_USERS": f"{libpython};{cocotb_config.pygpi_entry_point()}",
        "PYTHONPATH": os.pathsep.join(python_path),
        "TOPLEVEL_LANG": "verilog",
        "SWR_ROOT": str(root),
    })
    env.pop("COCOTB_TEST_FILTER", None)
    if test_filter:
        env["COCOTB_TEST_FILTER"] = test_filter
    return env


# POPPY
def poppy_commands(suite, build_dir):
    import cocotb_tools.config as cocotb_config

    vpi_library = cocotb_config.lib_name_path("vpi", "icarus")
    command = ["poppy", "sim", "--top", suite["toplevel"], "--timescale", "1ns/1ps",
               "--seed", str(suite["seed"]), "-vpi", str(vpi_library)]
    command += [f"-I{d}" for d in suite["includes"]]
    command += [f"-D{d}" for d in suite["defines"]]
    command += [f"-G{p}" for p in suite["parameters"]]
    command += suite["poppy_args"]
    command += [str(s) for s in suite["sources"]]
    check = command[:2] + ["--lint-only"] + command[2:]
    command += [f"+{p.lstrip('+')}" for p in suite["plusargs"]]
    return [check], lambda run_dir: command


# VERILATOR
def verilator_commands(suite, build_dir, coverage):
    import cocotb_tools.config as cocotb_config

    libs = cocotb_config.libs_dir
    harness = cocotb_config.share_dir / "lib" / "verilator" / "verilator.cpp"
    obj_dir = build_dir / "obj_dir"
    command = ["verilator", "--cc", "--exe", "--vpi", "--public-flat-rw", "--assert",
               "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--x-assign", "unique", "--x-initial", "unique",
               "-Mdir", str(obj_dir), "--top-module", suite["toplevel"],
               "--prefix", "Vtop", "-o", suite["toplevel"], "--timescale", "1ns/1ps",
               "-LDFLAGS",
               f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator"]
    if coverage:
        command += ["--coverage-line", "--coverage-user"]
    command += [f"-I{d}" for d in suite["includes"]]
    command += [f"-D{d}" for d in suite["defines"]]
    command += [f"-G{p}" for p in suite["parameters"]]
    command += suite["verilator_args"]
    command += [str(harness)] + [str(s) for s in suite["sources"]]
    make = ["make", "-j", str(COMPILE_JOBS), "-C", str(obj_dir), "-f", "Vtop.mk"]
    def run(run_dir):
        words = [str(obj_dir / suite["toplevel"])]
        words += [f"+{p.lstrip('+')}" for p in suite["plusargs"]]
        if coverage:
            words += [f"+verilator+coverage+file+{run_dir / 'coverage.dat'}"]
        words += [f"+verilator+seed+{suite['seed'] % 2147483647 or 1}",
                  "+verilator+rand+reset+2"]
        return words

    return [command, make], run


# RESULTS
def error_lines(log, limit=5):
    """First error reports of the simulator, such as failed assertions."""
    found = []
    with open(log, errors="replace") as text:
        for line in text:
            if line.startswith("ERROR:") or "%Error" in line:
                found.append("  " + line.strip())
                if len(found) == limit:
                    break
    return found


def read_results(path):
    tree = ElementTree.parse(path)
    passed, failed, names = 0, 0, []
    for case in tree.iter("testcase"):
        name = f"{case.get('classname')}.{case.get('name')}"
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
            names.append((name, "FAIL"))
        elif case.find("skipped") is not None:
            names.append((name, "SKIP"))
        else:
            passed += 1
            names.append((name, "PASS"))
    return passed, failed, names


def run_suite(root, name, sim, coverage, build_root, test_filter, timeout_s=None):
    result = {"name": name, "sim": sim, "status": "error", "passed": 0, "failed": 0,
              "problems": [], "tests": []}
    try:
        suite = read_suite(root, name)
    except SuiteError as error:
        result["problems"].append(str(error))
        return result
    if timeout_s:
        suite["timeout_s"] = timeout_s

    tag = f"{name}-{sim}" + ("-cov" if coverage else "")
    build_dir = build_root / tag
    if build_dir.exists():
        shutil.rmtree(build_dir)
    build_dir.mkdir(parents=True)

    try:
        env = cocotb_environment(suite, build_dir, root, test_filter)
        if sim == "poppy":
            builds, run = poppy_commands(suite, build_dir)
        else:
            builds, run = verilator_commands(suite, build_dir, coverage)
    except (SuiteError, ImportError) as error:
        result["problems"].append(str(error))
        return result

    for index, command in enumerate(builds):
        if shutil.which(command[0]) is None:
            result["problems"].append(f"{command[0]} not found")
            return result
        log = build_dir / f"build{index}.log"
        code, timed_out = run_logged(command, build_dir, env, log, BUILD_TIMEOUT_S)
        if timed_out or code != 0:
            what = "timed out" if timed_out else f"exit {code}"
            result["problems"].append(f"build failed ({what}), see {log}")
            result["status"] = "no-build"
            return result

    first = run(build_dir)[0]
    if shutil.which(first) is None and not Path(first).is_file():
        result["problems"].append(f"{first} not found")
        return result

    if suite["split_tests"] and not test_filter:
        try:
            names = discover_tests(suite)
        except SuiteError as error:
            result["problems"].append(str(error))
            return result
        jobs = []
        for test in names:
            run_dir = build_dir / test
            run_dir.mkdir()
            test_env = dict(env, COCOTB_TEST_FILTER=f"^{re.escape(test)}$",
                            COCOTB_RESULTS_FILE=str(run_dir / "results.xml"))
            jobs.append((run(run_dir), run_dir, test_env))
        with ThreadPoolExecutor(max_workers=len(jobs)) as pool:
            parts = list(pool.map(lambda job: run_once(*job, suite["timeout_s"]), jobs))
    else:
        parts = [run_once(run(build_dir), build_dir, env, suite["timeout_s"])]

    # MERGE
    statuses = {part["status"] for part in parts}
    for part in parts:
        result["passed"] += part["passed"]
        result["failed"] += part["failed"]
        result["tests"] += part["tests"]
        result["problems"] += part["problems"]
    result["seconds"] = max(part["seconds"] for part in parts)
    if "timeout" in statuses:
        result["status"] = "timeout"
    elif "error" in statuses:
        result["status"] = "error"
    else:
        result["status"] = "fail" if "fail" in statuses else "pass"
    if coverage and not list(build_dir.glob("**/coverage.dat")):
        result["problems"].append("no coverage.dat written")
    return result


def run_once(command, run_dir, env, timeout_s):
    """Run the simulator once in run_dir and read its results file."""
    part = {"status": "error", "passed": 0, "failed": 0, "tests": [], "problems": []}
    log = run_dir / "sim.log"
    with RUN_SLOTS:
        started = time.monotonic()
        code, timed_out = run_logged(command, run_dir, env, log, timeout_s)
        part["seconds"] = time.monotonic() - started
    if timed_out:
        part["status"] = "timeout"
        part["problems"].append(f"timeout after {timeout_s} s, see {log}")
    elif code != 0:
        part["problems"].append(f"simulator exit {code}, see {log}")
        part["problems"] += error_lines(log)

    results_file = run_dir / "results.xml"
    if not results_file.is_file():
        part["problems"].append(f"no results file, see {log}")
        return part
    try:
        passed, failed, tests = read_results(results_file)
    except ElementTree.ParseError as error:
        part["problems"].append(f"unreadable results file: {error}")
        return part
    part.update(passed=passed, failed=failed, tests=tests)
    if passed + failed == 0:
        part["problems"].append("no test ran")
    elif part["status"] != "timeout":
        part["status"] = "fail" if failed or part["problems"] else "pass"
    return part


KNOWN_FAILURES = "dv/tests/known_failures.txt"


def read_known_failures(path):
    """Map (suite, test) to the reason of every listed known failure."""
    known = {}
    if not path.is_file():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        entry, _, reason = line.partition("#")
        entry = entry.strip()
        if not entry:
            continue
        suite, _, test = entry.partition(":")
        if not test.strip() or not reason.strip():
            raise SystemExit(f"{path}:{number}: expected 'suite: module.test  # reason'")
        known[(suite.strip(), test.strip())] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("suites", nargs="*", help="suite names; all when none given")
    parser.add_argument("--sim", choices=SIMULATORS, default="poppy")
    parser.add_argument("--coverage", action="store_true",
                        help="Verilator only, build with line and user coverage")
    parser.add_argument("--root", type=Path, default=Path(__file__).resolve().parent.parent,
                        help="tree holding rtl/ and dv/")
    parser.add_argument("--build", type=Path, default=None, help="build folder")
    parser.add_argument("--test", default=None, help="regular expression for test names")
    parser.add_argument("--timeout", type=int, default=None,
                        help="seconds per simulator run, in place of the suite's timeout_s")
    parser.add_argument("-j", "--jobs", type=int, default=1)
    parser.add_argument("--list", action="store_true", help="print the suites and stop")
    parser.add_argument("--json", type=Path, default=None, help="write each suite's outcome")
    args = parser.parse_args()

    root = args.root.resolve()
    if args.list:
        print("\n".join(list_suites(root)))
        return 0
    if args.coverage and args.sim != "verilator":
        parser.error("--coverage needs --sim verilator")
    build_root = (args.build or root / "build").resolve()
    global COMPILE_JOBS, RUN_SLOTS
    COMPILE_JOBS = max(1, min(4, (os.cpu_count() or 1) // max(1, args.jobs)))
    RUN_SLOTS = threading.BoundedSemaphore(max(1, args.jobs))
    names = args.suites or list_suites(root)
    if not names:
        print("error: no suites found", file=sys.stderr)
        print("0 passed, 0 failed")
        return 1

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_suite, root, n, args.sim, args.coverage, build_root,
                               args.test, args.timeout) for n in names]
        results = [f.result() for f in futures]

    known = read_known_failures(root / KNOWN_FAILURES)
    total_passed = total_failed = total_known = 0
    broken = False
    for result in results:
        for test, status in result["tests"]:
            reason = known.get((result["name"], test))
            if reason is not None and status == "FAIL":
                print(f"  KNOWN {result['name']}: {test} ({reason})")
                result["failed"] -= 1
                total_known += 1
            elif reason is not None:
                print(f"  {status}  {result['name']}: {test} (listed as a known failure)")
            else:
                print(f"  {status}  {result['name']}: {test}")
        for problem in result["problems"]:
            print(f"  ERROR {result['name']}: {problem}")
        seconds = result.get("seconds")
        timing = f" in {seconds:.1f} s" if seconds is not None else ""
        print(f"{result['name']} ({args.sim}): {result['passed']} passed, "
              f"{result['failed']} failed{timing}")
        total_passed += result["passed"]
        total_failed += result["failed"]
        # A suite that could not run counts as one failed test.
        if result["problems"] and result["failed"] == 0:
            total_failed += 1
        broken |= bool(result["problems"])
    if args.json:
        args.json.write_text(json.dumps(results, indent=1, default=str))
    if total_known:
        print(f"{total_known} known failures, listed in {KNOWN_FAILURES}")
    print(f"{total_passed} passed, {total_failed} failed")
    return 1 if (broken or total_failed) else 0


if __name__ == "__main__":
    sys.exit(main())
