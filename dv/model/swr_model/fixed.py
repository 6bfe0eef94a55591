import os
import re
from pathlib import Path

import numpy as np

# SCALAR AND ARRAY ARITHMETIC


def _is_scalar(x):
    return isinstance(x, (int, np.integer))


def wrap(x, width):
    """Two's complement wrap to a signed width."""
    if _is_scalar(x):
        x = int(x) & ((1 << width) - 1)
        return x - (1 << width) if x >> (width - 1) else x
    x = np.asarray(x, dtype=np.int64) & ((1 << width) - 1)
    return np.where(x >> (width - 1), x - (1 << width), x)


def wrapu(x, width):
    if _is_scalar(x):
        return int(x) & ((1 << width) - 1)
    return np.asarray(x, dtype=np.int64) & ((1 << width) - 1)


def sat(x, width):
    """Saturate to a signed width."""
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    if _is_scalar(x):
        return min(max(int(x), low), high)
    return np.clip(np.asarray(x, dtype=np.int64), low, high)


def satu(x, width):
    high = (1 << width) - 1
    if _is_scalar(x):
        return min(max(int(x), 0), high)
    return np.clip(np.asarray(x, dtype=np.int64), 0, high)


def floor_shift(x, n):
    """Arithmetic right shift, rounding toward minus infinity."""
    if _is_scalar(x):
        return int(x) >> n if n >= 0 else int(x) << -n
    x = np.asarray(x, dtype=np.int64)
    return x >> n if n >= 0 else x << -n


def round_shift(x, n):
    """Arithmetic right shift with round half up: (x + 2^(n-1)) >> n."""
    if n <= 0:
        return floor_shift(x, n)
    if _is_scalar(x):
        return (int(x) + (1 << (n - 1))) >> n
    return (np.asarray(x, dtype=np.int64) + (1 << (n - 1))) >> n


def round_shift_sat(x, n, width):
    return sat(round_shift(x, n), width)


def quantize(value, frac_bits, width, rounding="half_up"):
    """Real value to a saturated signed code with frac_bits fraction bits."""
    scaled = np.asarray(value, dtype=np.float64) * (1 << frac_bits)
    if rounding == "half_up":
        code = np.floor(scaled + 0.5)
    elif rounding == "floor":
        code = np.floor(scaled)
    else:
        raise ValueError(f"unknown rounding {rounding}")
    code = sat(code.astype(np.int64), width)
    return int(code) if np.ndim(code) == 0 else code


# LANE PACKING


def pack_lanes(values, width):
    """Element i goes to bits [i*width +: width], as a packed array [N-1:0][W-1:0]."""
    word = 0
    mask = (1 << width) - 1
    for index, value in enumerate(values):
        word |= (int(value) & mask) << (index * width)
    return word


def unpack_lanes(word, width, count, signed=True):
    mask = (1 << width) - 1
    values = [(int(word) >> (index * width)) & mask for index in range(count)]
    if signed:
        values = [wrap(value, width) for value in values]
    return values


def pack_adc(samples):
    """Eight 6-bit ADC codes into adc_data, sample 0 oldest in the low bits."""
    return pack_lanes(samples, 6)


# PACKED TYPES FROM THE SHARED PACKAGE


class Bits:
    def __init__(self, width, signed=False):
        self.width = width
        self.signed = signed

    def pack(self, value):
        return int(value) & ((1 << self.width) - 1)

    def unpack(self, word):
        word &= (1 << self.width) - 1
        return wrap(word, self.width) if self.signed else word

    def zero(self):
        return 0


class Array:
    """Packed array [count-1:0] of element, index 0 in the low bits."""

    def __init__(self, element, count):
        self.element = element
        self.count = count
        self.width = element.width * count

    def pack(self, value):
        if _is_scalar(value):
            return int(value) & ((1 << self.width) - 1)
        if len(value) != self.count:
            raise ValueError(f"expected {self.count} elements, got {len(value)}")
        word = 0
        for index, item in enumerate(value):
            word |= self.element.pack(item) << (index * self.element.width)
        return word

    def unpack(self, word):
        step = self.element.width
        return [self.element.unpack(int(word) >> (index * step)) for index in range(self.count)]

    def zero(self):
        return [self.element.zero() for _ in range(self.count)]


class Struct:
    """Packed struct, first declared field in the most significant bits."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = fields
        self.width = sum(kind.width for _, kind in fields)
        self.offsets = {}
        position = self.width
        for field, kind in fields:
            position -= kind.width
            self.offsets[field] = position
        self.kinds = dict(fields)

    def pack(self, value=None, **fields):
        if _is_scalar(value):
            return int(value) & ((1 << self.width) - 1)
        merged = dict(value or {})
        merged.update(fields)
        unknown = set(merged) - set(self.kinds)
        if unknown:
            raise KeyError(f"{self.name} has no field {sorted(unknown)}")
        word = 0
        for field, item in merged.items():
            word |= self.kinds[field].pack(item) << self.offsets[field]
        return word

    def unpack(self, word):
        word = int(word)
        return {field: kind.unpack(word >> self.offsets[field]) for field, kind in self.fields}

    def zero(self):
        return {field: kind.zero() for field, kind in self.fields}

    def field_range(self, field):
        """(msb, lsb) of a field inside the packed word."""
        low = self.offsets[field]
        return low + self.kinds[field].width - 1, low


def _find_package():
    override = os.environ.get("SWR_PKG")
    if override:
        return Path(override)
    return Path(__file__).resolve().parents[3] / "rtl" / "swr_pkg.sv"


class Package:
    """The localparams and packed typedefs of swr_pkg, read from its source."""

    _LOCALPARAM = re.compile(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^;]+);")
    _TYPEDEF_STRUCT = re.compile(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", re.S)
    _TYPEDEF_PLAIN = re.compile(r"typedef\s+(logic[^;{}]*?|\w+\s*(?:\[[^\]]+\]\s*)+)\s+(\w+)\s*;")
    _FIELD = re.compile(r"^\s*(\w+)((?:\s+signed)?)\s*((?:\[[^\]]+\]\s*)*)(\w+)\s*$")

    def __init__(self, path=None):
        self.path = Path(path) if path else _find_package()
        text = re.sub(r"//[^\n]*", "", self.path.read_text())
        self.params = {}
        self.types = {}
        for match in re.finditer(
            r"localparam[^;]*;|typedef\s+struct\s+packed\s*\{.*?\}\s*\w+\s*;|typedef[^;{]*;", text, re.S
        ):
            item = match.group(0)
            if item.startswith("localparam"):
                local = self._LOCALPARAM.match(item)
                if not local:
                    raise ValueError(f"unparsed localparam: {item}")
                self.params[local.group(1)] = self._eval(local.group(2))
            elif "struct" in item:
                body, name = self._TYPEDEF_STRUCT.match(item).groups()
                self.types[name] = self._struct(name, body)
            else:
                plain = re.match(r"typedef\s+(.*)\s+(\w+)\s*;", item, re.S)
                if not plain:
                    raise ValueError(f"unparsed typedef: {item}")
                self.types[plain.group(2)] = self._kind(plain.group(1))

    def _eval(self, expression):
        def bits(match):
            return str(self.types[match.group(1)].width)

        expression = re.sub(r"\$bits\((\w+)\)", bits, expression)
        expression = re.sub(r"\b(SWR_\w+)\b", lambda m: str(self.params[m.group(1)]), expression)
        if not re.fullmatch(r"[\d\s+\-*/()]+", expression):
            raise ValueError(f"unparsed expression: {expression}")
        return int(eval(expression.replace("/", "//")))

    def _kind(self, declaration):
        match = self._FIELD.match(declaration + " _")
        if not match:
            raise ValueError(f"unparsed declaration: {declaration}")
        base, signed, ranges, _ = match.groups()
        dims = []
        for bounds in re.findall(r"\[([^\]]+)\]", ranges):
            high, low = bounds.rsplit(":", 1)
            dims.append(self._eval(high) - self._eval(low) + 1)
        if base == "logic":
            if not dims:
                return Bits(1, bool(signed))
            kind = Bits(dims[-1], bool(signed))
            dims = dims[:-1]
        else:
            kind = self.types[base]
        for count in reversed(dims):
            kind = Array(kind, count)
        return kind

    def _struct(self, name, body):
        fields = []
        for declaration in body.split(";"):
            declaration = " ".join(declaration.split())
            if not declaration:
                continue
            match = self._FIELD.match(declaration)
            if not match:
                raise ValueError(f"unparsed field in {name}: {declaration}")
            base, signed, ranges, field = match.groups()
            fields.append((field, self._kind(f"{base}{signed} {ranges}".strip())))
        return Struct(name, fields)

    def __getitem__(self, name):
        return self.types[name]


PKG = Package()
P = PKG.params

CTL = PKG["swr_ctl_t"]
STATUS = PKG["swr_status_t"]
X_WORD = PKG["swr_x_word_t"]
Z_WORD = PKG["swr_z_word_t"]
Y_WORD = PKG["swr_y_word_t"]
FB_WORD = PKG["swr_fb_word_t"]
DEC_WORD = PKG["swr_dec_word_t"]
SYNC_POS = PKG["swr_sync_pos_t"]
BM_REQ = PKG["swr_bm_req_t"]
BM_SET = PKG["swr_bm_set_t"]
SECTOR = PKG["swr_sector_t"]
CLOSE = PKG["swr_close_t"]
BANK = PKG["swr_bank_t"]
BANKS = PKG["swr_banks_t"]


def bank_words(bank):
    """A bank struct (dict or int) as 32-bit register words, word 0 first."""
    word = BANK.pack(bank)
    return [(word >> (32 * index)) & 0xFFFFFFFF for index in range(BANK.width // 32)]


def bank_from_words(words):
    word = 0
    for index, value in enumerate(words):
        word |= (int(value) & 0xFFFFFFFF) << (32 * index)
    return BANK.unpack(word)
