from dataclasses import dataclass, field

import numpy as np

from . import ddnp
from .fixed import BANK, quantize

Y_FRACTION = 4
Y_WIDTH = 8
PREAMBLE = (1, 1, 0, 0)
SYNC_PATTERN = 0xE35A
SYNC_LENGTH = 16


# BANKS


def make_bank(data_words, llr_shift=0, target=(0, 0), sync_pattern=SYNC_PATTERN, entries=None, est=(0,) * 8):
    """A bank dict with the fields that the detector and the branch metrics use."""
    bank = BANK.unpack(0)
    bank["det"]["data_words"] = data_words
    bank["det"]["llr_shift"] = llr_shift
    bank["itr"]["sync_pattern"] = sync_pattern
    bank["itr"]["sync_len"] = SYNC_LENGTH
    bank["eq"]["tgt"] = [int(target[0]) & 0x3FF, int(target[1]) & 0x3FF]
    bank["lts"]["est"] = [int(value) & 0xFF for value in est]
    if entries is None:
        entries = [ddnp.default_entry() for _ in range(32)]
    bank["ddnp"]["table_bits"] = ddnp.pack_entries(entries)
    return bank


def random_entries(rng, spread=1.0):
    """Entries with residual means, predictors and variances that exercise every field."""
    entries = []
    for _ in range(32):
        ivar = int(rng.integers(4, 24))
        entries.append({
            "rsvd": 0, "ivar": ivar, "lvar": ddnp.log_variance(ivar),
            "m0": int(rng.integers(-12, 13) * spread), "m1": int(rng.integers(-12, 13) * spread),
            "m2": int(rng.integers(-12, 13) * spread),
            "w1": int(rng.integers(-40, 41) * spread), "w2": int(rng.integers(-20, 21) * spread),
        })
    return entries


# SAMPLES


def sync_bits(pattern=SYNC_PATTERN, length=SYNC_LENGTH):
    return [(pattern >> (length - 1 - i)) & 1 for i in range(length)]


def equalized_codes(bits, target, sigma, rng):
    """Ideal monic target output on NRZ symbols plus white noise, as y codes."""
    symbols = 2.0 * np.asarray(bits, float) - 1.0
    g1, g2 = target[0] / 256.0, target[1] / 256.0
    y = symbols.copy()
    y[1:] += g1 * symbols[:-1]
    y[2:] += g2 * symbols[:-2]
    if sigma:
        y = y + sigma * rng.standard_normal(len(y))
    return quantize(y, Y_FRACTION, Y_WIDTH)


# SECTOR WORDS


@dataclass
class SectorPlan:
    data_words: int
    bank: int = 0
    seq: int = 0
    bank_load: int = 0
    snap_en: int = 0
    status: int = 0
    preamble_bits: int = 192
    postamble_bits: int = 64
    sigma: float = 0.0
    target: tuple = (0, 0)
    sync_pattern: int = SYNC_PATTERN
    sync_delay: int = 2          # words after the word that holds data bit 0
    empty_sos: bool = False
    abort_after: int = None      # data bits delivered before an abort, None for a normal close
    no_sync: bool = False
    erase_rate: float = 0.0
    stray_sync: int = None       # list index of a word that also carries a sync position of another sector
    bits: np.ndarray = None
    y: np.ndarray = None
    words: list = field(default_factory=list)
    sync: tuple = None


def build_sector(plan, rng):
    """Bit-grid words of one sector as timing recovery sends them after the equalizer.

    Fills plan.bits (from the first preamble bit) and plan.y unless they are given,
    plan.words (list of (ctl dict, 8 codes)) and plan.sync (word number of data bit
    0, lane, and the list index of the word with which the sync position goes out).
    """
    data_bits = 8 * plan.data_words
    head = list(np.resize(PREAMBLE, plan.preamble_bits)) + sync_bits(plan.sync_pattern)
    if plan.bits is None:
        data = list(rng.integers(0, 2, data_bits))
        tail = list(rng.integers(0, 2, plan.postamble_bits))
        plan.bits = np.array(head + data + tail, np.int64)
    if plan.y is None:
        plan.y = equalized_codes(plan.bits, plan.target, plan.sigma, rng)
    erase = (rng.random(len(plan.bits)) < plan.erase_rate).astype(int)

    start = len(head)
    if plan.no_sync:
        last = start + data_bits // 2
    elif plan.abort_after is not None:
        last = start + plan.abort_after - 1
    else:
        last = start + data_bits + 31
    word_count = last // 8 + 1

    def ctl(**fields):
        base = {"valid": 1, "bank": plan.bank, "seq": plan.seq, "snap_en": plan.snap_en, "status": plan.status}
        base.update(fields)
        return base

    words = []
    if plan.empty_sos:
        words.append((ctl(sos=1, bank_load=plan.bank_load, empty=1), [0] * 8))
    for number in range(word_count):
        bits = range(8 * number, 8 * number + 8)
        fields = {}
        if not words:
            fields.update(sos=1, bank_load=plan.bank_load)
        if 8 * number + 7 < start and not plan.no_sync:
            fields["preamble"] = 1
        if plan.no_sync:
            fields["preamble"] = 1
        end = start + data_bits - 1
        if plan.abort_after is None and not plan.no_sync and 8 * number <= end < 8 * number + 8:
            fields.update(dend=1, lane=end % 8)
        if plan.abort_after is None and not plan.no_sync and number == word_count - 1:
            fields["close"] = 1
        fields["erase"] = sum(int(erase[b]) << i for i, b in enumerate(bits))
        samples = [int(plan.y[b]) if b <= last else 0 for b in bits]
        words.append((ctl(**fields), samples))

    if plan.no_sync or plan.abort_after is not None:
        status = plan.status | (1 if plan.no_sync else 2)
        words.append((ctl(close=1, empty=1, status=status), [0] * 8))
    plan.words = words

    offset = 1 if plan.empty_sos else 0
    if plan.no_sync:
        plan.sync = None
    else:
        data_word = start // 8
        last_word = len(words) - (2 if plan.abort_after is not None else 1)
        index = min(offset + data_word + plan.sync_delay, last_word)
        plan.sync = (data_word, start % 8, index)
    return plan


def schedule(plans, rng, bubble_rate=0.0, gap=(20, 40), empty_rate=0.0):
    """Cycle-by-cycle input: list of (word or None, sync or None).

    Sectors follow each other with the given gap only. A bank may be loaded again
    once its previous sector has passed every unit that uses its state, which the
    configuration unit guarantees at the top level; a testbench that drives this
    schedule holds a load word back until then.
    """
    cycles = []
    for plan in plans:
        for _ in range(int(rng.integers(gap[0], gap[1] + 1))):
            cycles.append((None, None))
        for index, (ctl, samples) in enumerate(plan.words):
            while rng.random() < bubble_rate:
                cycles.append((None, None))
            if empty_rate and index and not ctl.get("close") and rng.random() < empty_rate:
                cycles.append(({"ctl": {"valid": 1, "empty": 1, "bank": plan.bank, "seq": plan.seq,
                                        "snap_en": plan.snap_en, "status": plan.status}, "smp": [0] * 8}, None))
            sync = None
            if plan.sync is not None and index == plan.sync[2]:
                sync = {"valid": 1, "seq": plan.seq, "word": plan.sync[0], "lane": plan.sync[1]}
            elif plan.stray_sync is not None and index == plan.stray_sync:
                sync = {"valid": 1, "seq": (plan.seq + 1) % 256, "word": 3, "lane": 5}
            cycles.append(({"ctl": dict(ctl), "smp": list(samples)}, sync))
    for _ in range(40):
        cycles.append((None, None))
    return cycles
