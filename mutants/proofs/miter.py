"""Sequential equivalence of a module and its mutated copy, as a miter proved by sby."""

import configparser
import json
import os
import re
import shutil
import signal
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

RESET_FLOPS = {"$adff", "$adffe", "$aldff", "$aldffe", "$dffsr", "$dffsre"}
PLAIN_FLOPS = {"$dff", "$dffe"}
SYNC_FLOPS = PLAIN_FLOPS | {"$sdff", "$sdffe", "$sdffce"}
REFERENCE = re.compile(r"^[A-Za-z_][\w.\[\]]*$")


class JobError(Exception):
    pass


def module_of(text):
    found = re.search(r"^\s*module\s+(\w+)", text, re.M)
    return found.group(1) if found else None


def packages_of(paths):
    names = []
    for path in paths:
        found = re.search(r"^\s*package\s+(\w+)\s*;", (ROOT / path).read_text(), re.M)
        if found:
            names.append(found.group(1))
    return names


def header_ports(text):
    """Port names and directions in the order of the module header."""
    header = text.split(");", 1)[0]
    ports = []
    for line in header.splitlines():
        code = line.split("//", 1)[0].strip()
        if not re.match(r"(input|output|inout)\b", code):
            continue
        found = re.match(r"(input|output)\b.*?(\w+)\s*(\[[^\]]*\]\s*)*,?$", code)
        if not found:
            raise JobError(f"port line not understood: {code}")
        ports.append((found.group(2), found.group(1)))
    return ports


def parent_instances(path, top):
    """Localparams of the parent and the parameter text of each instance of top."""
    text = (ROOT / path).read_text()
    code = "\n".join(line.split("//", 1)[0] for line in text.splitlines())
    locals_ = re.findall(r"^\s*(localparam\b[^;]*;)", code, re.M)
    instances = re.findall(rf"\b{top}\s*#\s*\((.*?)\)\s*(\w+)\s*\(", code, re.S)
    if not instances:
        raise JobError(f"{path} holds no instance of {top}")
    return locals_, [(name, " ".join(params.split())) for params, name in instances]


# GATE COPY
def write_gate(row, files, renamed, build, mutate, edits):
    """Copies of the files that define the renamed modules, with the row's fault or the edits."""
    pattern = re.compile(r"\b(" + "|".join(map(re.escape, renamed)) + r")\b")
    gate_files = []
    applied = mutate is None
    unused = [old for old, _ in edits]
    for path in files:
        text = (ROOT / path).read_text()
        if module_of(text) not in renamed:
            continue
        if mutate and path == row["file"]:
            text = mutate(text)
            applied = True
        for old, new in edits:
            if text.count(old) > 1:
                raise JobError(f"edit '{old}' matches {path} more than once")
            if old in text:
                text = text.replace(old, new)
                unused.remove(old)
        target = build / "gate" / (Path(path).stem + "_mutant.sv")
        target.parent.mkdir(parents=True, exist_ok=True)
        target.write_text(pattern.sub(r"\1_mutant", text))
        gate_files.append(target)
    if not applied:
        raise JobError(f"{row['file']} is not among the renamed modules of the job")
    if unused:
        raise JobError(f"edits not found: {unused}")
    return gate_files


# STATE OF THE ORIGINAL
def elaborate(build, sources, top, out):
    script = (f"read_slang --top {top} {' '.join(str(s) for s in sources)}; "
              f"memory_collect; write_json {out}")
    done = subprocess.run(["yosys", "-q", "-p", script], cwd=build, capture_output=True,
                          text=True)
    if done.returncode != 0:
        raise JobError("elaboration failed:\n" + (done.stderr or done.stdout)[-2000:])
    return json.loads(Path(out).read_text())["modules"][top]


def state_of(module, prefix, free):
    """Named registers and memory words under prefix, split by whether reset sets them."""
    reset_bits, plain_bits, memories = set(), set(), []
    for cell in module["cells"].values():
        bits = [b for b in cell["connections"].get("Q", []) if isinstance(b, int)]
        if cell["type"] in RESET_FLOPS:
            reset_bits.update(bits)
        elif cell["type"] in PLAIN_FLOPS:
            plain_bits.update(bits)
        elif cell["type"] == "$mem_v2":
            name = cell["parameters"]["MEMID"].lstrip("\\")
            size = int(cell["parameters"]["SIZE"], 2)
            offset = int(cell["parameters"]["OFFSET"], 2)
            memories.append((name, offset, size))

    free_bits = set()
    for name, net in module["netnames"].items():
        if name.startswith(prefix) and name[len(prefix):] in free:
            free_bits.update(b for b in net["bits"] if isinstance(b, int))
    missing = free - {n[len(prefix):] for n in module["netnames"] if n.startswith(prefix)}
    if missing:
        raise JobError(f"free registers not found: {sorted(missing)}")

    registers, skipped = [], []
    flop_bits = reset_bits | plain_bits
    for name, net in sorted(module["netnames"].items()):
        if not name.startswith(prefix) or net.get("hide_name"):
            continue
        bits = net["bits"]
        if not all(isinstance(b, int) and b in flop_bits for b in bits):
            continue
        if free_bits.intersection(bits):
            continue
        if not REFERENCE.match(name):
            skipped.append(name)
            continue
        registers.append((name[len(prefix):], not plain_bits.isdisjoint(bits)))
    words = []
    for name, offset, size in memories:
        if name.startswith(prefix) and REFERENCE.match(name):
            words += [f"{name[len(prefix):]}[{offset + k}]" for k in range(size)]
        elif name.startswith(prefix):
            skipped.append(name)
    return registers, words, skipped


# HARNESS
def harness(top, packages, locals_, pairs, ports, widths, state, invariants, masked,
            assume_state):
    lines = ["// Miter of the original and the mutated copy, written by mutants/proofs/miter.py.",
             "module swr_miter"] + [f"  import {p}::*;" for p in packages] + ["("]
    declared = ["    input logic clk", "    input logic rst_n"]
    for label, _ in pairs:
        for port, direction in ports:
            if direction == "input" and port not in ("clk", "rst_n"):
                declared.append(f"    input logic [{widths[label][port] - 1}:0] {label}_{port}")
    lines.append(",\n".join(declared))
    lines.append(");")
    lines += [f"  {item}" for item in locals_]
    lines += ["", "  logic first_q = 1'b1;", "  logic rst_n_both;", "",
              "  always_ff @(posedge clk) first_q <= 1'b0;", "",
              "  assign rst_n_both = rst_n && !first_q;", ""]

    # PAIRS
    for label, params in pairs:
        for side, module in (("gold", top), ("gate", f"{top}_mutant")):
            lines += [f"  logic [{widths[label][p] - 1}:0] {side}_{label}_{p};"
                      for p, d in ports if d == "output"]
            connections = []
            for port, direction in ports:
                if port == "clk":
                    connections.append("      .clk(clk)")
                elif port == "rst_n":
                    connections.append("      .rst_n(rst_n_both)")
                elif direction == "input":
                    connections.append(f"      .{port}({label}_{port})")
                else:
                    connections.append(f"      .{port}({side}_{label}_{port})")
            parameters = f" #({params})" if params else ""
            lines += [f"  {module}{parameters} {side}_{label} (", ",\n".join(connections),
                      "  );", ""]

    # PROPERTIES
    lines.append("  always_comb begin")
    if assume_state:
        lines.append("    if (first_q) begin")
        for label, _ in pairs:
            registers, words = state[label]
            plain = [n for n, is_plain in registers if is_plain] + words
            lines += [f"      assume (gold_{label}.{n} == gate_{label}.{n});" for n in plain]
        lines.append("    end")
    for label, _ in pairs:
        registers, words = state[label]
        for port in [p for p, d in ports if d == "output"]:
            check = f"assert (gold_{label}_{port} == gate_{label}_{port});"
            if port in masked:
                check = f"if ({masked[port].replace('gold.', f'gold_{label}.')}) {check}"
            lines.append("    " + check)
        if assume_state:
            lines += [f"    assert (gold_{label}.{n} == gate_{label}.{n});"
                      for n in [n for n, _ in registers] + words]
        for invariant in invariants:
            lines.append("    " + invariant.replace("gold.", f"gold_{label}.")
                         .replace("gate.", f"gate_{label}."))
    lines += ["  end", "", "endmodule", ""]
    return "\n".join(lines)


# SHARED START
def share_start(text):
    """In the first cycle every register of the copy without a reset shows the original's value.

    Returns the edited RTLIL and the number of such registers left with a start of their own.
    """
    wires = set(re.findall(r"^\s*wire .*?(\\\S+)$", text, re.M))
    out, block, own, count = [], None, 0, 0
    for line in text.splitlines():
        if block is None:
            found = re.match(r"\s*cell (\$\w+) ", line)
            if found and found.group(1) in SYNC_FLOPS:
                block = [line]
            else:
                out.append(line)
            continue
        block.append(line)
        if line.strip() != "end":
            continue
        q = next((b for b in block if b.strip().startswith("connect \\Q ")), None)
        signal = q.strip()[len("connect \\Q "):] if q else ""
        found = re.fullmatch(r"\\(gate_\S+)( \[[\d:]+\])?", signal)
        width = next((int(b.split()[-1]) for b in block
                      if b.strip().startswith("parameter \\WIDTH ")), None)
        gold = "\\gold_" + found.group(1)[len("gate_"):] if found else None
        if found and gold in wires and width:
            count += 1
            own_q = f"$shared${count}"
            out.append(f"  wire width {width} {own_q}")
            out += [b.replace(q, q.replace(signal, own_q)) if b is q else b for b in block]
            out += [f"  cell $mux $shared_mux${count}", f"    parameter \\WIDTH {width}",
                    f"    connect \\A {own_q}", f"    connect \\B {gold}{found.group(2) or ''}",
                    "    connect \\S \\first_q", f"    connect \\Y {signal}", "  end"]
        else:
            out += block
            own += 1 if "gate_" in signal else 0
        block = None
    return "\n".join(out) + "\n", own


def sections(job_path):
    job = configparser.ConfigParser(interpolation=None)
    job.read(job_path)
    return [job[name] for name in job.sections() if name.split(".")[0] == "miter"]


def run(name, section, row, mutate, build):
    """Build one miter of a row's job and prove it; return (proved, message)."""
    top = section["top"]
    files = section["files"].split()
    renamed = section.get("renamed", top).split()
    free = set(section.get("free", "").split())
    depth = section.getint("depth", 4)
    engine = section.get("engine", "smtbmc bitwuzla")
    timeout = section.getint("timeout", 900)
    invariants = [line.strip() for line in section.get("invariants", "").splitlines()
                  if line.strip()]
    edits = [tuple(part.strip().replace("\\n", "\n") for part in line.split("=>"))
             for line in section.get("edits", "").splitlines() if line.strip()]
    masked = dict(tuple(part.strip() for part in line.split(":", 1))
                  for line in section.get("masked", "").splitlines() if line.strip())
    if not section.getboolean("fault", True):
        mutate = None

    if build.exists():
        shutil.rmtree(build)
    build.mkdir(parents=True)
    gate_files = write_gate(row, files, renamed, build, mutate, edits)

    text = (ROOT / next(f for f in files if module_of((ROOT / f).read_text()) == top)).read_text()
    ports = header_ports(text)
    if "parent" in section:
        locals_, instances = parent_instances(section["parent"], top)
        pairs = [(instance, params) for instance, params in instances]
    else:
        locals_, pairs = [], [("dut", "")]
    packages = packages_of(files)
    gold_sources = [ROOT / f for f in files]

    # Port widths and registers come from the original alone, elaborated in the same frame.
    probe = build / "probe.sv"
    pair_stubs = []
    for label, params in pairs:
        parameters = f" #({params})" if params else ""
        pair_stubs.append(f"  {top}{parameters} gold_{label} ();")
    probe.write_text("module swr_miter\n" + "".join(f"  import {p}::*;\n" for p in packages) +
                     "();\n" + "".join(f"  {item}\n" for item in locals_) +
                     "\n".join(pair_stubs) + "\nendmodule\n")
    module = elaborate(build, gold_sources + [probe], "swr_miter", build / "probe.json")
    widths, state, skipped = {}, {}, []
    for label, _ in pairs:
        prefix = f"gold_{label}."
        widths[label] = {}
        for port, _ in ports:
            net = module["netnames"].get(prefix + port)
            if net is None:
                raise JobError(f"port {port} of {top} not found after elaboration")
            widths[label][port] = len(net["bits"])
        registers, words, missed = state_of(module, prefix, free)
        state[label] = (registers, words)
        skipped += missed

    # Structural provers take the shared start as logic, induction takes it as an assumption.
    structural = engine.startswith("abc")
    miter = build / "swr_miter.sv"
    miter.write_text(harness(top, packages, locals_, pairs, ports, widths, state, invariants,
                             masked, assume_state=not structural))
    sources = gold_sources + gate_files + [miter]
    read = f"read_slang --top swr_miter {' '.join(s.name for s in sources)}"
    own = 0
    if structural:
        plain = build / "swr_miter.il"
        paths = " ".join(str(s) for s in sources)
        done = subprocess.run(["yosys", "-q", "-p", f"read_slang --top swr_miter {paths}; "
                               f"prep -top swr_miter; write_rtlil {plain.name}"],
                              cwd=build, capture_output=True, text=True)
        if done.returncode != 0:
            raise JobError("miter elaboration failed:\n" + (done.stderr or done.stdout)[-2000:])
        shared, own = share_start(plain.read_text())
        sources = [build / "swr_miter_shared.il"]
        sources[0].write_text(shared)
        read = f"read_rtlil {sources[0].name}"
    sby = build / f"{name}.sby"
    sby.write_text("\n".join([
        "[options]", "mode prove", f"depth {depth}", f"timeout {timeout}", "",
        "[engines]", engine, "",
        "[script]", read, "prep -top swr_miter", "",
        "[files]", *[str(s) for s in sources], ""]))
    try:
        proc = subprocess.Popen(["sby", "-f", sby.name], cwd=build, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True, start_new_session=True)
        stdout, _ = proc.communicate(timeout=timeout + 120)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGTERM)
        proc.communicate()
        return False, f"sby ran past {timeout} s"
    status = re.findall(r"DONE \((\w+), rc=(\d+)\)", stdout)
    counts = sum(len(r) for r, _ in state.values()) + sum(len(w) for _, w in state.values())
    summary = (f"{len(pairs)} pair(s), {counts} registers and words matched, "
               f"{len(free)} free, depth {depth}, {engine}")
    if skipped:
        summary += f", {len(skipped)} names not referable: {' '.join(skipped[:4])}"
    if own:
        summary += f", {own} registers of the copy start on their own"
    if proc.returncode == 0 and status and status[-1][0] == "PASS":
        return True, summary
    return False, summary + "\n" + "\n".join(stdout.splitlines()[-8:])
