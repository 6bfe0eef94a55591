import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
PKG = ROOT / "rtl" / "swr_pkg.sv"

PARAM_RE = re.compile(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^;]+);")
STRUCT_RE = re.compile(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", re.S)
TYPEDEF_RE = re.compile(r"typedef\s+(logic(?:\s+signed)?)\s*((?:\[[^\]]+\]\s*)+)(\w+)\s*;")
ARRAY_TYPEDEF_RE = re.compile(r"typedef\s+(\w+)\s*((?:\[[^\]]+\]\s*)+)(\w+)\s*;")
FIELD_RE = re.compile(r"^\s*(\w+)(?:\s+signed)?\s*((?:\[[^\]]+\]\s*)*)(\w+)\s*;")


class Layout:
    """Widths of the package's types and the bit offsets of struct fields."""

    def __init__(self, text=None):
        if text is None:
            text = PKG.read_text()
        text = re.sub(r"//[^\n]*", "", text)
        self.params = {}
        self.widths = {"logic": 1}
        self.fields = {}
        self._parse(text)

    def eval(self, expr):
        expr = expr.strip()
        bits = re.fullmatch(r"\$bits\((\w+)\)", expr.replace(" ", ""))
        if bits:
            return self.widths[bits.group(1)]

        def repl(match):
            name = match.group(0)
            if name in self.params:
                return str(self.params[name])
            raise KeyError(name)

        expr = re.sub(r"\$bits\((\w+)\)", lambda m: str(self.widths[m.group(1)]), expr)
        expr = re.sub(r"[A-Za-z_]\w*", repl, expr)
        return int(eval(expr, {"__builtins__": {}}))

    def dims(self, text):
        total = 1
        for hi, lo in re.findall(r"\[([^:\]]+):([^\]]+)\]", text):
            total *= abs(self.eval(hi) - self.eval(lo)) + 1
        return total

    def _parse(self, text):
        items = []
        for match in PARAM_RE.finditer(text):
            items.append((match.start(), "param", match))
        for match in STRUCT_RE.finditer(text):
            items.append((match.start(), "struct", match))
        for match in TYPEDEF_RE.finditer(text):
            items.append((match.start(), "typedef", match))
        for match in ARRAY_TYPEDEF_RE.finditer(text):
            if match.group(1) != "logic":
                items.append((match.start(), "array", match))
        for _, kind, match in sorted(items, key=lambda item: item[0]):
            if kind == "param":
                self.params[match.group(1)] = self.eval(match.group(2))
            elif kind == "typedef":
                self.widths[match.group(3)] = self.dims(match.group(2))
            elif kind == "array":
                self.widths[match.group(3)] = self.widths[match.group(1)] * self.dims(match.group(2))
            else:
                self._struct(match.group(2), match.group(1))

    def _struct(self, name, body):
        members = []
        for line in body.split(";"):
            line = line.strip()
            if not line:
                continue
            match = FIELD_RE.match(line + ";")
            if not match:
                raise ValueError(f"cannot parse field '{line}' of {name}")
            base, packed, field = match.groups()
            width = self.widths[base] * self.dims(packed)
            members.append((field, base, width))
        offset = 0
        placed = {}
        for field, base, width in reversed(members):
            placed[field] = (offset, width, base)
            offset += width
        self.fields[name] = placed
        self.widths[name] = offset

    def flatten(self, name, prefix="", offset=0):
        """Leaf fields of a struct as (path, lsb, width), lowest bit first."""
        leaves = []
        for field, (lsb, width, base) in sorted(self.fields[name].items(), key=lambda kv: kv[1][0]):
            path = f"{prefix}{field}"
            if base in self.fields:
                leaves.extend(self.flatten(base, path + ".", offset + lsb))
            else:
                leaves.append((path, offset + lsb, width))
        return leaves
