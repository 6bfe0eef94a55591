#!/usr/bin/env python3
"""Prove a synthesized or routed netlist of one unit equal to its RTL."""

import argparse
import gzip
import json
import os
import re
import shutil
import subprocess
import sys
import time
from collections import Counter
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from filelist import FileList, FileListError  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
CELL_GROUPS = ["AO_RVT_SS_nldm_211120.lib.gz", "INVBUF_RVT_SS_nldm_220122.lib.gz",
               "OA_RVT_SS_nldm_211120.lib.gz", "SEQ_RVT_SS_nldm_220123.lib",
               "SIMPLE_RVT_SS_nldm_211120.lib.gz"]
CELL_LEF = "asap7sc7p5t_28_R_1x_220121a.lef"
REFERENCE_TIMEOUT_S = 1800
X_KINDS = {"x", "undriven", "full_case", "parallel_case"}
REFUSED_KINDS = {"stop", "z"}
VERILOG_WORDS = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign",
                 "supply0", "supply1", "tri", "wand", "wor"}


def fail(message):
    print(f"error: {message}")
    print("0 passed, 1 failed")
    return 1


# LIBRARIES
def read_text(path):
    if path.suffix == ".gz":
        with gzip.open(path, "rt") as text:
            return text.read()
    return path.read_text()


def liberty_cells(paths):
    cells = set()
    for path in paths:
        cells.update(re.findall(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", read_text(path),
                                re.MULTILINE))
    return cells


def physical_cells(lef):
    """LEF macros whose every pin is power or ground (tap, fill and decap cells)."""
    found = set()
    macro, signal_pins, pin = None, 0, None
    for line in lef.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "MACRO":
            macro, signal_pins, pin = words[1], 0, None
        elif macro and words[0] == "PIN":
            pin = words[1]
            signal_pins += 1
        elif macro and pin and words[0] == "USE" and words[1] in ("POWER", "GROUND"):
            signal_pins -= 1
            pin = None
        elif macro and words[0] == "END" and len(words) > 1 and words[1] == macro:
            if signal_pins == 0:
                found.add(macro)
            macro = None
    return found


# NETLIST
def netlist_instances(path):
    """Cell types instantiated in the netlist, modules it defines, and unconnected ones."""
    modules = set()
    types = Counter()
    bare = Counter()
    instance = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(?:#\(.*?\)\s*)?(\\\S+|[A-Za-z_][\w$\[\]]*)\s*\((.*)$")
    with open(path) as text:
        for line in text:
            header = re.match(r"\s*module\s+([\w$\\]+)", line)
            if header:
                modules.add(header.group(1))
                continue
            match = instance.match(line)
            if not match or match.group(1) in VERILOG_WORDS:
                continue
            types[match.group(1)] += 1
            if re.match(r"\s*\)\s*;", match.group(3)):
                bare[match.group(1)] += 1
    return modules, types, bare


# REFERENCE
def write_reference(top, flist, macro_libs, work, threads):
    command = ["gatesyn", "ref", "--top", top, "--unit-per-file", "--threads", str(threads),
               "-o", str(work / "in" / "ref.v"), "--findings", str(work / "in" / "ref.findings")]
    for lib in macro_libs:
        command += ["--lib", str(lib)]
    for define in flist.defines:
        command += ["-D", define]
    for include in flist.includes:
        command += ["-I", str(ROOT / include)]
    command += [str(f) for f in flist.design_files()]
    done = subprocess.run(command, cwd=ROOT, capture_output=True, text=True,
                          timeout=REFERENCE_TIMEOUT_S, stdin=subprocess.DEVNULL)
    (work / "reference.log").write_text(done.stdout + done.stderr)
    return done.returncode


def read_findings(path):
    kinds = Counter()
    places = {}
    for line in path.read_text().splitlines():
        kind, _, place = line.partition(" ")
        kinds[kind] += 1
        places.setdefault(kind, []).append(place)
    return kinds, places


# JOB
def job_text(top, libs, golden_x, budget, memory, threads):
    def quoted(items):
        return "[" + ", ".join(f"'{item}'" for item in items) + "]"

    lines = ["input_paths:",
             "  - ['in/ref.v', 'in/ref.v.boxes']",
             "  - ['in/netlist.v', 'in/ref.v.boxes']",
             f"verilog_design1_top: '{top}'",
             f"verilog_design2_top: '{top}'",
             f"liberty_files: {quoted(libs)}",
             "mode: replace",
             f"golden_x: {golden_x}",
             "coarse_cells: true",
             "clock: ['clk']",
             "hints: ['in/stages']",
             f"budget_wall_s: {budget}",
             f"budget_rss_gb: {memory}",
             f"threads: {threads}",
             "report_json: report.json",
             "log_file: eqcheck.log"]
    return "\n".join(lines) + "\n"


def copy_tree(source, target):
    """Hard links where the file system allows, because the stages of a large unit are big."""
    def link(src, dst):
        try:
            os.link(src, dst)
        except OSError:
            shutil.copy2(src, dst)
    shutil.copytree(source, target, copy_function=link)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True, help="the unit")
    parser.add_argument("--netlist", type=Path, required=True, help="synthesized or routed")
    parser.add_argument("--stages", type=Path, required=True,
                        help="the stages folder of the synthesis run behind the netlist")
    parser.add_argument("--filelist", type=Path, default=ROOT / "rtl" / "swr_default.f")
    parser.add_argument("--build", type=Path, default=None,
                        help="working folder, build/equiv/<top> when not given")
    parser.add_argument("--budget", type=int, default=3600, help="wall seconds for the check")
    parser.add_argument("--memory", type=float, default=12, help="GB the check may hold")
    parser.add_argument("-j", "--threads", type=int, default=2)
    args = parser.parse_args()

    # INPUTS
    if "FLOW_HOME" not in os.environ:
        return fail("FLOW_HOME is not set, so the platform libraries cannot be found")
    platform = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7"
    lib_dir = platform / "lib" / "NLDM"
    cell_libs = [lib_dir / f"asap7sc7p5t_{group}" for group in CELL_GROUPS]
    macro_libs = sorted(lib_dir.glob("fakeram7_*.lib")) + sorted(lib_dir.glob("fakeregfile_*.lib"))
    cell_lef = platform / "lef" / CELL_LEF
    missing = [str(p) for p in cell_libs + [cell_lef, args.netlist, args.stages / "ladder.txt"]
               if not p.is_file()]
    if missing:
        return fail(f"missing inputs {missing}")
    try:
        flist = FileList(args.filelist.resolve(), ROOT)
    except FileListError as error:
        return fail(str(error))
    if args.top not in flist.modules():
        return fail(f"{args.top} is in no file of {args.filelist.name}")

    # The checker refuses a path through a symbolic link and inputs in its own
    # folder, so it runs in the resolved working folder with the inputs copied
    # into in/ below it.
    work = (args.build or ROOT / "build" / "equiv" / args.top).resolve()
    if work.exists():
        shutil.rmtree(work)
    (work / "in").mkdir(parents=True)
    start = time.monotonic()

    # NETLIST CELLS
    # Tap, fill and decap cells of the routed netlist have no Liberty view and
    # are dropped by the checker. Only cells without signal pins and without
    # connections may be dropped, and the report must drop exactly these.
    modules, types, bare = netlist_instances(args.netlist)
    known = liberty_cells(cell_libs + macro_libs)
    physical = physical_cells(cell_lef)
    unknown = {cell for cell in types if cell not in known and cell not in modules}
    not_physical = sorted(unknown - physical)
    if not_physical:
        return fail(f"cells with neither a Liberty view nor a module: {not_physical}")
    connected = sorted(cell for cell in unknown if bare[cell] != types[cell])
    if connected:
        return fail(f"physical cells with connections: {connected}")
    dropped = sum(types[cell] for cell in unknown)
    shutil.copy2(args.netlist, work / "in" / "netlist.v")
    copy_tree(args.stages.resolve(), work / "in" / "stages")

    # REFERENCE
    try:
        status = write_reference(args.top, flist, macro_libs, work, args.threads)
    except subprocess.TimeoutExpired:
        return fail(f"the reference ran past {REFERENCE_TIMEOUT_S} s")
    except FileNotFoundError:
        return fail("gatesyn not found")
    if status != 0 or not (work / "in" / "ref.v").is_file():
        return fail(f"the reference was not written (exit {status}), see {work / 'reference.log'}")
    kinds, places = read_findings(work / "in" / "ref.findings")
    refused = sorted(REFUSED_KINDS & set(kinds))
    if refused:
        return fail(f"the reference finds {refused}: {places[refused[0]][:5]}")

    for kind in sorted(set(kinds) - {"wire", "memory", "module", "file", "box"}):
        print(f"finding {kind}: {kinds[kind]}, first {places[kind][:3]}")

    # CHECK
    # The netlist must first agree whatever an x of the RTL holds. Only where
    # the RTL leaves values open and that check finds a difference is it run
    # again with the x as a don't-care, which the claim then names.
    libs = [str(p) for p in cell_libs + macro_libs]
    open_values = X_KINDS & set(kinds)
    for golden_x in ["free", "dont_care"]:
        (work / "job.yaml").write_text(job_text(args.top, libs, golden_x,
                                                args.budget, args.memory, args.threads))
        print(f"equivalence: {args.top}, {args.netlist}, golden_x {golden_x}, in {work}",
              flush=True)
        try:
            done = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=work,
                                  capture_output=True, text=True, timeout=args.budget + 300,
                                  stdin=subprocess.DEVNULL)
        except subprocess.TimeoutExpired:
            return fail(f"the check ran past its budget of {args.budget} s")
        except FileNotFoundError:
            return fail("eqcheck not found")
        (work / f"eqcheck_{golden_x}.out").write_text(done.stdout + done.stderr)
        try:
            report = json.loads((work / "report.json").read_text())
        except (OSError, ValueError) as error:
            print("\n".join((done.stdout + done.stderr).splitlines()[-20:]))
            return fail(f"no report from the check (exit {done.returncode}): {error}")
        (work / "report.json").rename(work / f"report_{golden_x}.json")
        (work / "eqcheck.log").rename(work / f"eqcheck_{golden_x}.log")

        # VERDICT
        resources = report.get("resources") or {}
        counted = report.get("counted") or {}
        print(f"verdict {report.get('verdict')} (exit {done.returncode}), "
              f"{counted.get('outputs_compared', '?')} outputs and "
              f"{counted.get('box_pins_compared', '?')} macro pins compared, "
              f"{dropped} physical cells dropped")
        print(f"claim: {report.get('claim') or report.get('why')}")
        print(f"hints: {str(report.get('hints'))[:300]}")
        print(f"check {resources.get('wall_s', 0):.0f} s, "
              f"peak {resources.get('peak_rss_mb', '?')} MB, "
              f"whole step {time.monotonic() - start:.0f} s")
        if done.returncode != 1 or not open_values:
            break

    if done.returncode != 0:
        for reason in report.get("reasons", [])[:10]:
            print(f"  {reason}")
        for difference in (report.get("comparison") or {}).get("differences", [])[:10]:
            print(f"  differs at {difference.get('golden')} / {difference.get('candidate')}, "
                  f"frame {difference.get('frames')}")
        hints = str(report.get("hints") or "")
        if hints and "it served" not in hints:
            print("note: the stages did not guide the check (hints above), and they must "
                  "come from the synthesis run behind the netlist")
        return fail(f"eqcheck exited with {done.returncode}, see {work}/eqcheck_{golden_x}.log")
    if counted.get("instances_dropped") != [0, dropped]:
        return fail(f"the check dropped {counted.get('instances_dropped')} instances, "
                    f"where {dropped} physical cells were expected in the netlist")
    print("1 passed, 0 failed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
