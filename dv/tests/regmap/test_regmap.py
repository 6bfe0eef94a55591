import math
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from pkg_layout import ROOT, Layout  # noqa: E402

DOC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "swr_regs.h"

SAVE_BLOCKS = {
    "FE": "swr_fe_snap_t",
    "ITR": "swr_itr_snap_t",
    "EQ": "swr_eq_snap_t",
    "DDNP": "swr_ddnp_snap_t",
    "LTS": "swr_lts_snap_t",
}


# DOCUMENT TABLES
def section(text, title):
    match = re.search(rf"^{re.escape(title)}\n-+\n(.*?)(?=^[^\n]+\n-{{3,}}\n|\Z)", text, re.S | re.M)
    if not match:
        raise AssertionError(f"section '{title}' missing from {DOC.name}")
    return match.group(1)


def list_tables(body):
    tables = []
    for chunk in body.split(".. list-table::")[1:]:
        rows = []
        for row in re.split(r"\n   \* - ", chunk)[1:]:
            row = row.split("\n\n")[0]
            cells = [re.sub(r"\s+", " ", cell).strip() for cell in re.split(r"\n     - ", row)]
            rows.append(cells)
        if not rows:
            raise AssertionError("empty list-table")
        tables.append(rows)
    return tables


def table_dicts(rows):
    header = rows[0]
    out = []
    for row in rows[1:]:
        if len(row) != len(header):
            raise AssertionError(f"row {row} does not match header {header}")
        out.append(dict(zip(header, row)))
    return out


def bit_range(text):
    match = re.fullmatch(r"(\d+)(?::(\d+))?", text.strip())
    if not match:
        return None
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) else high
    return high, low


def mask_of(high, low):
    return ((1 << (high - low + 1)) - 1) << low


class Doc:
    def __init__(self):
        text = DOC.read_text()
        regmap = list_tables(section(text, "Register map"))
        self.registers = table_dicts(regmap[0])
        self.regions = table_dicts(regmap[1])
        self.fields = table_dicts(list_tables(section(text, "Register fields"))[0])
        self.bank = table_dicts(list_tables(section(text, "Banks"))[0])
        self.save = table_dicts(list_tables(section(text, "Save buffers"))[0])

    def field_list(self):
        """(register, field, high, low) for every plain field of the field table."""
        out = []
        for row in self.fields:
            registers = [name.strip() for name in row["register"].split(",")]
            names = [row["field"]]
            ranges = [row["bits"]]
            spread = re.fullmatch(r"([A-Z_]+?)(\d+) to [A-Z_]+?(\d+)", row["field"])
            if spread:
                stem, first, last = spread.group(1), int(spread.group(2)), int(spread.group(3))
                names = [f"{stem}{index}" for index in range(first, last + 1)]
                ranges = [part.strip() for part in row["bits"].split(",")]
                assert len(names) == len(ranges), row
            for register in registers:
                for name, bits in zip(names, ranges):
                    high, low = bit_range(bits)
                    out.append((register, name, high, low))
        return out


# HEADER
def header_macros():
    macros = {}
    for line in HEADER.read_text().splitlines():
        match = re.match(r"#define\s+(SWR_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\s*$", line)
        if match:
            macros[match.group(1)] = int(match.group(2), 0)
    return macros


DOCUMENT = Doc()
MACROS = header_macros()
LAYOUT = Layout()


def lookup(name):
    assert name in MACROS, f"{name} missing from {HEADER.name}"
    return MACROS[name]


# TESTS
def test_register_addresses_and_resets():
    for row in DOCUMENT.registers:
        name = row["name"]
        assert lookup(f"SWR_{name}") == int(row["address"], 16), name
        assert lookup(f"SWR_{name}_RESET") == int(row["reset"], 16), name
        assert row["access"] in ("RW", "RO", "W1C", "WO"), name
        assert int(row["address"], 16) % 4 == 0, name


def test_no_undocumented_register():
    documented = {f"SWR_{row['name']}" for row in DOCUMENT.registers}
    for name, value in MACROS.items():
        if re.fullmatch(r"SWR_[A-Z0-9_]+", name) and not re.search(
            r"_(RESET|REDUCED|SHIFT|MASK|WORD|BASE|WORDS|BITS)$", name
        ):
            if name.startswith(("SWR_BANK_STATE_", "SWR_STATUS_", "SWR_SAVE_")):
                continue
            assert name in documented, f"{name} in the header but not in the register map"


def test_regions_and_overlap():
    spans = []
    for row in DOCUMENT.registers:
        address = int(row["address"], 16)
        spans.append((address, address + 4, row["name"]))
    for row in DOCUMENT.regions:
        base = int(row["base"], 16)
        words = int(row["words"])
        assert lookup(f"SWR_{row['name']}_BASE") == base, row["name"]
        spans.append((base, base + 4 * words, row["name"]))
    spans.sort()
    for (_, end, name), (start, _, other) in zip(spans, spans[1:]):
        assert end <= start, f"{name} overlaps {other}"
    assert max(end for _, end, _ in spans) <= 1 << 16


def test_bank_size_matches_package():
    words = LAYOUT.widths["swr_bank_t"] // 32
    assert LAYOUT.widths["swr_bank_t"] % 32 == 0
    assert lookup("SWR_BANK_WORDS") == words
    for row in DOCUMENT.regions:
        if row["name"].startswith("BANK"):
            assert int(row["words"]) == words, row["name"]


def test_save_buffer_layout():
    offset = 0
    for row in DOCUMENT.save:
        assert int(row["offset"], 16) == offset, row["name"]
        assert lookup(f"SWR_SAVE_{row['name']}") == offset, row["name"]
        if row["name"] in SAVE_BLOCKS:
            width = LAYOUT.widths[SAVE_BLOCKS[row["name"]]]
            assert int(row["words"]) == math.ceil(width / 32), row["name"]
        offset += 4 * int(row["words"])
    assert offset // 4 == lookup("SWR_SAVE_WORDS")
    for row in DOCUMENT.regions:
        if row["name"].startswith("SAVE"):
            assert int(row["words"]) == offset // 4, row["name"]


def test_register_fields():
    for register, name, high, low in DOCUMENT.field_list():
        prefix = "SWR_IRQ" if register.startswith("IRQ_") else f"SWR_{register}"
        assert lookup(f"{prefix}_{name}_SHIFT") == low, (register, name)
        assert lookup(f"{prefix}_{name}_MASK") == mask_of(high, low), (register, name)


def test_bank_fields_against_package():
    leaves = {}
    for path, lsb, width in LAYOUT.flatten("swr_bank_t"):
        parts = path.split(".")
        block = parts[0]
        field = parts[-1] if parts[-1] != "table_bits" else "table"
        leaves[(block, field.upper())] = (lsb, width)
    blocks = {name: LAYOUT.fields["swr_bank_t"][name] for name in LAYOUT.fields["swr_bank_t"]}
    checked = 0
    for row in DOCUMENT.bank:
        block = row["block"]
        field = row["field"]
        lsb, width = leaves[(block, field)]
        block_lsb = blocks[block][0]
        first, _, last = row["words"].partition("-")
        assert int(first) == block_lsb // 32, (block, field)
        assert int(last or first) == (block_lsb + blocks[block][1]) // 32 - 1, (block, field)
        word = int(row["word"])
        assert word == lsb // 32, (block, field)
        name = f"SWR_BANK_{block.upper()}_{field}"
        assert lookup(f"{name}_WORD") == word, name
        bits = bit_range(row["bits"].split(",")[0])
        if width <= 32:
            assert bits is not None, (block, field)
            high, low = bits
            assert low == lsb % 32 and high - low + 1 == width, (block, field)
            assert lookup(f"{name}_SHIFT") == low, name
            assert lookup(f"{name}_MASK") == mask_of(high, low), name
        else:
            assert lsb % 32 == 0, (block, field)
            assert str(width) in row["bits"] or field == "TABLE", (block, field)
        checked += 1
    documented = {(row["block"], row["field"]) for row in DOCUMENT.bank}
    for (block, field), _ in leaves.items():
        if field.startswith("RSVD"):
            continue
        assert (block, field) in documented, f"{block}.{field} has no row in the bank table"
    assert checked > 0


def test_ddnp_entry_words():
    entry = LAYOUT.widths["swr_ddnp_entry_t"]
    assert entry == 64
    table = LAYOUT.fields["swr_ddnp_par_t"]["table_bits"]
    base = LAYOUT.fields["swr_bank_t"]["ddnp"][0] + table[0]
    assert base // 32 == lookup("SWR_BANK_DDNP_TABLE_WORD")


def test_tad_fields_against_chapter():
    chapter = (ROOT / "doc" / "spec" / "tad.rst").read_text()
    rows = table_dicts(list_tables(section(chapter, "Words and parameters"))[0])
    fields = LAYOUT.fields["swr_tad_par_t"]
    named = {row["field"].strip("`"): row["range"] for row in rows}
    assert set(named) == {name for name in fields if not name.startswith("rsvd")}
    for name, span in named.items():
        low, _, high = span.partition(" to ")
        assert int(low) == 0 and int(high) == (1 << fields[name][1]) - 1, name


if __name__ == "__main__":
    tests = [value for key, value in sorted(globals().items()) if key.startswith("test_")]
    failed = 0
    for test in tests:
        try:
            test()
        except AssertionError as error:
            failed += 1
            print(f"FAIL {test.__name__}: {error}")
    print(f"{len(tests) - failed} passed, {failed} failed")
    sys.exit(1 if failed or not tests else 0)
