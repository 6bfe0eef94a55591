import random
import sys
from pathlib import Path

TESTS_DIR = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(TESTS_DIR / "top"))
sys.path.insert(0, str(TESTS_DIR / "regmap"))

import test_top  # noqa: E402
import topenv  # noqa: E402
from test_regmap import DOCUMENT  # noqa: E402
from topenv import Beat, port_sectors  # noqa: E402
from swr_model import chain, fixed  # noqa: E402

PROGRAM_DEPTH = 1024
ROW_DEPTH = 4096
READY_DEPTH = 4096
END, START, RESET, WRITE, READ, ROWS, IDLE, WAIT_LAST, WAIT_DONE = range(9)
# Control outputs must be known in every cycle from the reset on. The stream's
# tlast and sector-start bit count as control, because the decoder's framer may
# act on them without looking at tvalid. Every other output is data and must be
# known only while the signal that qualifies it is high.
CONTROL = ("m_axis_tvalid", "m_axis_tlast", "m_axis_tuser[0]", "pready", "pslverr", "irq", "fmt_sync_found",
           "fmt_sector_done")
IDLE_CYCLES = 1000


# PROGRAM FILES


class Program:
    def __init__(self):
        self.words = []
        self.rows = []
        self.ready = [1] * READY_DEPTH

    def add(self, op, a=0, b=0):
        self.words.append((op, a, b))

    def write(self, address, value):
        self.add(WRITE, address, value)

    def send(self, rows):
        self.add(ROWS, len(self.rows), len(rows))
        self.rows += rows

    def save(self, folder):
        self.add(END)
        assert len(self.words) <= PROGRAM_DEPTH and len(self.rows) <= ROW_DEPTH
        folder.mkdir(parents=True, exist_ok=True)
        (folder / "program.hex").write_text("".join(f"{op:08x}{a:08x}{b:08x}\n" for op, a, b in self.words))
        (folder / "rows.hex").write_text("".join(f"{pack_row(row):016x}\n" for row in self.rows) or "0\n")
        (folder / "ready.hex").write_text("".join(f"{bit}\n" for bit in self.ready))


def pack_row(row):
    return (row["valid"] << 63 | row["rg"] << 62 | row["sg"] << 61 | row["head"] << 57 | row["zone"] << 51
            | fixed.pack_adc(row["adc"]))


# LOG


class Log:
    def __init__(self, path):
        self.lines = [line.split() for line in path.read_text().splitlines()] if path.is_file() else []

    def of(self, kind):
        return [line[1:] for line in self.lines if line and line[0] == kind]

    def ended(self):
        return bool(self.of("end"))

    def beats(self):
        """Accepted beats with every bit known, and the cycles of those with unknown bits."""
        beats, unknown = [], []
        for cycle, data, user, last in self.of("beat"):
            if known_hex(data + user) and last in "01":
                beats.append(Beat(int(cycle), int(data, 16), int(user, 16), int(last)))
            else:
                unknown.append(cycle)
        return beats, unknown


def known_hex(text):
    return all(c in "0123456789abcdef" for c in text)


def common_problems(log):
    problems = [] if log.ended() else ["the simulation did not reach its end"]
    problems += [f"program word {pc} is not valid" for pc, in log.of("bad_program")]
    problems += [f"cycle {c}: {name} is {value}{' in reset' if reset == '1' else ''}"
                 for c, name, value, reset in log.of("unknown")]
    problems += [f"cycle {c}: {name} high in reset" for c, name in log.of("high_in_reset")]
    problems += [f"cycle {c}: watchdog, {count} {what} not seen" for c, what, count in log.of("watchdog")]
    problems += [f"cycle {c}: write of {int(a, 16):#06x} pslverr {e}, {w} wait states"
                 for c, a, e, w in log.of("write") if (e, w) != ("0", "0")]
    problems += [f"cycle {c}: beat with unknown bits" for c in log.beats()[1]]
    problems += [f"cycle {c}: sector done with status {s} seq {q}" for c, s, q in log.of("done")
                 if not known_hex(s + q)]
    return problems


# RESET FROM UNKNOWN STATE


def reset_image():
    """(address, reset value) of every register, bank word and save-buffer word."""
    words = [(int(row["address"], 16), int(row["reset"], 16)) for row in DOCUMENT.registers]
    for region in DOCUMENT.regions:
        base = int(region["base"], 16)
        words += [(base + 4 * offset, 0) for offset in range(int(region["words"]))]
    return words


def prepare_reset_from_unknown(folder):
    program = Program()
    program.add(START)
    program.add(RESET, 1)
    program.add(READ, 0x0000)
    program.add(IDLE, IDLE_CYCLES)
    for address, _ in reset_image():
        program.add(READ, address)
    program.save(folder)


def check_reset_from_unknown(log):
    problems = common_problems(log)
    start = dict(log.of("start"))
    unknown = [name for name in CONTROL if start.get(name, "x") not in ("0", "1")]
    if not unknown:
        problems.append("every control output is known before reset, so the netlist did not start unknown")

    reads = log.of("read")
    expected = [(0x0000, topenv.ID_VALUE)] + reset_image()
    if len(reads) != len(expected):
        return problems + [f"{len(reads)} reads logged, {len(expected)} expected"], []
    for index, ((cycle, address, data, error, waits), (want_address, value)) in enumerate(zip(reads, expected)):
        # The first read is set up as rst_n rises, so its first access cycle ends on
        # the release edge, still in reset. It then has the normal wait state and
        # the extra one of the first cycle after the release.
        want_waits = "3" if index == 0 else "1"
        if int(address, 16) != want_address or (data, error, waits) != (f"{value:032b}", "0", want_waits):
            problems.append(f"cycle {cycle}: read of {want_address:#06x} gave {data} pslverr {error} with "
                            f"{waits} wait states, expected {value:#010x}, 0 and {want_waits}")
    info = [f"control outputs unknown before reset: {', '.join(unknown) or 'none'}",
            "data outputs unknown while not qualified: "
            + (", ".join(name for _, name in log.of("idle_unknown")) or "none")]
    return problems, info


# ONE SECTOR END TO END

SECTOR_BITS = 4096


def sector_setup():
    bank = topenv.frozen_bank(test_top.FIR, test_top.TARGET, head=3, zone=5, data_words=SECTOR_BITS // 8)
    banks = [bank, topenv.frozen_bank(test_top.FIR, test_top.TARGET),
             topenv.frozen_bank(test_top.FIR, test_top.TARGET)]
    plan = test_top.sector_plan(test_top.noiseless(), SECTOR_BITS, 1, head=3, zone=5)
    return banks, plan


def prepare_sector_end_to_end(folder):
    banks, plan = sector_setup()
    program = Program()
    program.add(START)
    program.add(RESET, 4)
    program.add(IDLE, 4)
    for offset, word in enumerate(fixed.bank_words(banks[0])):
        program.write(topenv.BANK_BASE[0] + 4 * offset, word)
    program.write(topenv.CMD, 1 << 4)
    program.send(test_top.rows_of([plan]))
    program.add(WAIT_LAST, 1, 2000)
    program.add(WAIT_DONE, 1, 2000)
    program.add(IDLE, 3)
    rng = random.Random(11)
    program.ready = [int(rng.random() < 0.8) for _ in range(READY_DEPTH)]
    program.save(folder)


def check_sector_end_to_end(log):
    problems = common_problems(log)
    banks, plan = sector_setup()
    port, partial = port_sectors(log.beats()[0])
    dones = [(int(c), int(s, 16), int(q, 16)) for c, s, q in log.of("done") if known_hex(s + q)]
    syncs = log.of("sync")
    rows_start = log.of("rows")
    if len(port) != 1 or partial:
        return problems + [f"{len(port)} sectors and {len(partial)} further beats on the port"], []
    if port[0][-1].status != 0:
        problems.append(f"sector status {port[0][-1].status:#x}")
    if len(syncs) != 1:
        problems.append(f"{len(syncs)} sync pulses")
    if [(s, q) for _, s, q in dones] != [(0, 0)]:
        problems.append(f"sector dones {dones}")
    try:
        test_top.assert_decodes(port[0], plan.readback.data_bits, "noiseless sector")
    except AssertionError as error:
        problems.append(str(error))

    # chain model on the rows as driven, idle up to the sector
    first = int(rows_start[0][0])
    driven = [topenv.idle_row() for _ in range(first - 1)] + test_top.rows_of([plan])
    expected = chain.run(banks, topenv.model_rows(driven, [chain.sector_start(0, 0, 1, snap_en=1)]))
    if len(expected.sectors) != 1:
        problems.append(f"the model expects {len(expected.sectors)} sectors")
    else:
        problems += test_top.check_port_sector(port[0], expected.sectors[0], "sector 0")
    info = [f"{len(port[0])} beats from cycle {port[0][0].cycle}, rows from cycle {first}, "
            f"sector done in cycle {dones[0][0] if dones else '-'}"]
    return problems, info


TESTS = {
    "reset_from_unknown": (prepare_reset_from_unknown, check_reset_from_unknown),
    "sector_end_to_end": (prepare_sector_end_to_end, check_sector_end_to_end),
}
