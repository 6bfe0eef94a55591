#!/usr/bin/env python3
"""Draw one-line RTL faults across the unit files and add them to the mutant table."""

import argparse
import configparser
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
HEADER = [
    "# Deliberate test bugs. Each row is applied to a copy of the RTL under",
    "# build/mutants/<id>/ and run against its catching test; the product RTL",
    "# is never changed. Rows are only added. A row leaves the table only if it",
    "# does not build or its line is gone.",
]
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "status"]

# CONTROL LINES
# A line is control when it drives or tests a signal whose name says state,
# valid, enable, count, pointer, select, handshake or marker.
CONTROL_NAME = re.compile(
    r"(state|valid|_en(_|$)|^en_|enable|count|cnt|ptr|pointer|sel|select|ready|req|ack|"
    r"grant|accept|issue|stall|busy|full|empty|sos|close|dend|abort|preamble|servo|sync|"
    r"last|first|start|done|load|flush|marker|commit|slot|window)")
IDENTIFIER = re.compile(r"\b[A-Za-z_]\w*\b")
KEYWORDS = {"if", "else", "case", "begin", "end", "assign", "always_ff", "always_comb",
            "posedge", "negedge", "or", "and", "not", "unique", "priority", "logic"}

# LINES THAT ARE NOT DRAWN
SKIPPED = re.compile(
    r"^\s*(module|endmodule|input|output|inout|parameter|localparam|import|typedef|package|"
    r"endpackage|logic|wire|reg|bit|int|genvar|function|endfunction|task|endtask|generate|"
    r"endgenerate|begin|end\b|endcase|default\s*:|`|\$|assert|assume|cover|property|"
    r"endproperty|sequence|\.|\)|for\s*\(|initial|final|always_ff|always_comb|always_latch)")


def code_part(line):
    return line.split("//", 1)[0].rstrip()


def is_candidate(code):
    if not code.strip() or SKIPPED.match(code):
        return False
    if not re.search(r"(?<![=!<>])=(?!=)|<=|\bif\s*\(|\bcase\s*\(|\?", code):
        return False
    # Reset tests, generate conditions and parameter arithmetic are not logic.
    if re.search(r"\bif\s*\(\s*!?\s*rst_n\s*\)", code):
        return False
    start, end = mutable_span(code)
    names = [n for n in IDENTIFIER.findall(code[start:end]) if n not in KEYWORDS]
    return any(not n.isupper() for n in names) or not names


def is_control(code):
    names = [n for n in IDENTIFIER.findall(code) if n not in KEYWORDS]
    return any(CONTROL_NAME.search(n.lower()) for n in names)


# OPERATORS
# Each entry is a name, a pattern for the site and its replacement. Sites are
# searched right of the assignment, or in the condition of an if or case.
def replace_literal(match, delta):
    text = match.group(0)
    sized = re.fullmatch(r"(\d+)'([dhb])([0-9a-fA-F_]+)", text)
    if sized:
        width, base, digits = sized.groups()
        radix = {"d": 10, "h": 16, "b": 2}[base]
        value = (int(digits.replace("_", ""), radix) + delta) % (1 << int(width))
        spelled = {"d": str(value), "h": format(value, "x"), "b": format(value, "b")}[base]
        return f"{width}'{base}{spelled}"
    return str(max(0, int(text) + delta))


OPERATORS = [
    ("eq-to-ne", re.compile(r"(?<![=!<>])==(?!=)"), lambda m: "!="),
    ("ne-to-eq", re.compile(r"!=(?!=)"), lambda m: "=="),
    ("lt-to-le", re.compile(r"(?<![<\-])<(?![<=])"), lambda m: "<="),
    ("gt-to-ge", re.compile(r"(?<![>\-=])>(?![>=])"), lambda m: ">="),
    ("ge-to-gt", re.compile(r"(?<![>])>=(?!=)"), lambda m: ">"),
    ("plus-to-minus", re.compile(r"(?<![+])\+(?![+:=])"), lambda m: "-"),
    ("minus-to-plus", re.compile(r"(?<![-])-(?![-:>=])"), lambda m: "+"),
    ("and-to-or", re.compile(r"&&"), lambda m: "||"),
    ("or-to-and", re.compile(r"\|\|"), lambda m: "&&"),
    ("bitand-to-bitor", re.compile(r"(?<![&])&(?![&=])"), lambda m: "|"),
    ("bitor-to-bitand", re.compile(r"(?<![|])\|(?![|=\-])"), lambda m: "&"),
    ("constant-plus-one", re.compile(r"(?<![\w'.])(\d+'[dhb][0-9a-fA-F_]+|\d+)(?![\w'.])"),
     lambda m: replace_literal(m, 1)),
    ("constant-minus-one", re.compile(r"(?<![\w'.])(\d+'[dhb][0-9a-fA-F_]+|\d+)(?![\w'.])"),
     lambda m: replace_literal(m, -1)),
]


def mutable_span(code):
    """Start and end of the text where faults may go."""
    condition = re.search(r"\b(if|case)\s*\(", code)
    if condition:
        start = condition.end()
        depth, index = 1, start
        while index < len(code) and depth:
            depth += {"(": 1, ")": -1}.get(code[index], 0)
            index += 1
        return start, index - 1
    assignment = re.search(r"(<=|(?<![=!<>])=(?!=))", code)
    if assignment:
        return assignment.end(), len(code)
    return 0, len(code)


def inside_brackets(code, position):
    return code[:position].count("[") > code[:position].count("]")


def cast_widths(code):
    """Spans of parenthesized widths of casts, as in (WIDTH + 2)'(value)."""
    spans, opened = [], []
    for index, char in enumerate(code):
        if char == "(":
            opened.append(index)
        elif char == ")" and opened:
            start = opened.pop()
            if code[index + 1:index + 2] == "'":
                spans.append((start, index))
    return spans


def faults(code):
    """Every (operator, new line) that changes the code, in the fixed order."""
    start, end = mutable_span(code)
    found = []
    for name, pattern, replacement in OPERATORS:
        for match in pattern.finditer(code, start, end):
            if inside_brackets(code, match.start()):
                continue
            if any(first < match.start() < last for first, last in cast_widths(code)):
                continue
            new = code[:match.start()] + replacement(match) + code[match.end():]
            if new != code:
                found.append((name, new))
                break
    condition = re.search(r"\bif\s*\(", code)
    if condition:
        inner = code[condition.end():end]
        found.append(("negate-condition",
                      code[:condition.end()] + "!(" + inner + ")" + code[end:]))
        terms = inner.rsplit("&&", 1)
        if len(terms) == 2 and terms[0].count("(") == terms[0].count(")"):
            found.append(("drop-enable-term",
                          code[:condition.end()] + terms[0].rstrip() + code[end:]))
    return found


# TABLE
def read_table(path):
    rows = []
    if not path.is_file():
        return rows
    for line in path.read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{path}: row '{line[:40]}' has {len(fields)} fields")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(path, rows):
    lines = HEADER + ["\t".join(COLUMNS)]
    lines += ["\t".join(str(row[c]) for c in COLUMNS) for row in rows]
    path.write_text("\n".join(lines) + "\n")


def shuffle(items, count, random_source):
    """Draw count items once with shuf, seeded by the fixed random source."""
    if count <= 0 or not items:
        return []
    done = subprocess.run(["shuf", f"--random-source={random_source}", "-n", str(count)],
                          input="\n".join(items) + "\n", capture_output=True, text=True,
                          check=True)
    return done.stdout.split("\n")[:-1]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--config", type=Path, default=ROOT / "mutants" / "draw.ini")
    parser.add_argument("--table", type=Path, default=ROOT / "mutants" / "table.tsv")
    parser.add_argument("--root", type=Path, default=ROOT)
    parser.add_argument("--count", type=int, default=None, help="rows to add")
    args = parser.parse_args()

    config = configparser.ConfigParser(interpolation=None)
    if not config.read(args.config):
        raise SystemExit(f"{args.config}: missing")
    count = args.count or config.getint("draw", "count")
    random_source = args.root / config.get("draw", "random_source")
    if not random_source.is_file():
        raise SystemExit(f"{random_source}: missing")

    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    control, data = [], []
    for unit, files in config["units"].items():
        for name in files.split():
            path = args.root / name
            if not path.is_file():
                raise SystemExit(f"{path}: listed for {unit} but missing")
            in_function = False
            for number, line in enumerate(path.read_text().splitlines(), 1):
                code = code_part(line)
                if re.match(r"\s*function\b", code):
                    in_function = True
                elif re.match(r"\s*endfunction\b", code):
                    in_function = False
                    continue
                if in_function or (name, str(number)) in taken:
                    continue
                if not is_candidate(code) or not faults(code):
                    continue
                entry = f"{unit}\t{name}\t{number}"
                (control if is_control(code) else data).append(entry)

    control_count = count // 2
    drawn = shuffle(sorted(control), control_count, random_source)
    drawn += shuffle(sorted(data), count - len(drawn), random_source)
    if len(drawn) < count:
        print(f"warning: only {len(drawn)} lines could be drawn", file=sys.stderr)

    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for entry in drawn:
        unit, name, number = entry.split("\t")
        line = (args.root / name).read_text().splitlines()[int(number) - 1]
        code = code_part(line)
        choices = faults(code)
        operator, new = choices[next_id % len(choices)]
        rows.append({"id": f"m{next_id:03d}", "unit": unit, "file": name, "line": number,
                     "old": code.strip(), "new": new.strip(), "test": "-",
                     "status": f"drawn ({operator}, {'control' if is_control(code) else 'data'})"})
        print(f"m{next_id:03d} {unit} {name}:{number} {operator}")
        next_id += 1
    write_table(args.table, rows)
    print(f"{len(drawn)} rows added to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
