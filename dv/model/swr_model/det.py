import math
from dataclasses import dataclass, field

import numpy as np

from . import ddnp
from .fixed import wrap

STATES = 16
WINDOW_BITS = 128
WARM_BITS = 32
STEPS = 96
FIRST_ROW = 18
WINDOW0_FIRST_STEP = 16
PM_BITS = 14
PM_MASK = (1 << PM_BITS) - 1
START_PENALTY = 4096
DIFF_MAX = 31
SLOTS = 12
ENGINES = 6

# Schedule offsets from the issue cycle of step 95
SLOT_FREE_AFTER = 1
MERGE_READY_AFTER = 91
MERGE_OUTPUT_DELAY = 2
CLOSE_ALONE_DELAY = 5
ARRIVAL_DELAY = 2
REQUEST_DELAY = 1
BM_LATENCY = 6

NEVER = math.inf


# TRELLIS TABLES
# A state holds the last four bits with the newest in bit 0. Seen from state s',
# predecessor index i names state {i, s'[3:2]} and metric {i, s'} of the set.


def _tables():
    target = np.arange(STATES)
    index = np.arange(4)
    before = (index[None, :] << 2) | (target[:, None] >> 2)
    metric = (index[None, :] << 4) | target[:, None]
    return before, metric


PRED, BM4_INDEX = _tables()
PATTERN_FIRST = (np.arange(64) >> 1)
PATTERN_SECOND = np.arange(64) & 31


def signed_pm(value):
    value = np.asarray(value, np.int64) & PM_MASK
    return np.where(value >> (PM_BITS - 1), value - (1 << PM_BITS), value)


# PER-WINDOW ARITHMETIC


def forward(bm4_steps, start_state, llr_shift, first_step):
    """ACS over steps first_step..95 of a batch of windows.

    bm4_steps is [batch, 96, 64]. start_state is -1 for a window with a warm-up.
    Returns the end path metrics and, per row step, (winner, older loser index and
    difference, newer loser index and difference), each [batch, 16].
    """
    batch = bm4_steps.shape[0]
    metric = np.zeros((batch, STATES), np.int64)
    known = start_state >= 0
    metric[known] = START_PENALTY
    metric[known, start_state[known]] = 0
    rows = {}
    batch_index = np.arange(batch)[:, None, None]
    index = np.arange(4)
    for step in range(first_step, STEPS):
        candidate = (metric[batch_index, PRED[None]] + bm4_steps[:, step][:, BM4_INDEX]) & PM_MASK
        relative = signed_pm(candidate - candidate[:, :, :1])
        winner = np.argmin(relative, axis=2)
        if step >= FIRST_ROW:
            best = np.take_along_axis(candidate, winner[:, :, None], 2)
            row = [winner]
            for bit in (2, 1):
                differs = ((index[None, None, :] ^ winner[:, :, None]) & bit) != 0
                masked = np.where(differs, relative, np.iinfo(np.int64).max)
                loser = np.argmin(masked, axis=2)
                gap = (np.take_along_axis(candidate, loser[:, :, None], 2) - best)[:, :, 0] & PM_MASK
                row += [loser, np.minimum(DIFF_MAX, gap >> llr_shift)]
            rows[step] = row
        metric = np.take_along_axis(candidate, winner[:, :, None], 2)[:, :, 0]
    return metric, rows


def backward(metric, rows):
    """Sweep rows 95 down to 18; hard bits and reliabilities of positions 32..159."""
    batch = metric.shape[0]
    batch_index = np.arange(batch)
    state = np.argmin(signed_pm(metric - metric[:, :1]), axis=1)
    registers = np.full((batch, STATES), DIFF_MAX, np.int64)
    hard = np.zeros((batch, 192), np.int64)
    soft = np.zeros((batch, 192), np.int64)
    states = np.arange(STATES)
    bit_of = (states[:, None] >> np.arange(4)[None, :]) & 1  # [state, bit]
    for step in range(STEPS - 1, FIRST_ROW - 1, -1):
        winner, older, older_gap, newer, newer_gap = rows[step]

        # move along the winners
        moved = np.full((batch, STATES), DIFF_MAX, np.int64)
        source = PRED[states[None, :], winner]
        np.minimum.at(moved, (np.repeat(batch_index, STATES), source.ravel()), registers.ravel())

        # inject the ML state's losers
        for loser, gap in ((older, older_gap), (newer, newer_gap)):
            place = PRED[state, loser[batch_index, state]]
            moved[batch_index, place] = np.minimum(moved[batch_index, place], gap[batch_index, state])

        # trace and clear
        state = PRED[state, winner[batch_index, state]]
        moved[batch_index, state] = DIFF_MAX

        for bit, position in ((3, 2 * step - 4), (2, 2 * step - 3)):
            mine = bit_of[state, bit]
            differs = bit_of[None, :, bit] != mine[:, None]
            hard[:, position] = mine
            soft[:, position] = np.min(np.where(differs, moved, DIFF_MAX), axis=1)
        registers = moved
    return hard, soft


# SECTOR BOOKKEEPING


@dataclass
class Sector:
    index: int
    sos_ctl: dict
    sos_cycle: int
    data_words: int
    llr_shift: int
    start_state: int
    table: object
    words: list = field(default_factory=list)     # (cycle, samples, erase) of non-empty words
    sync: tuple = None                             # (W, L, cycle)
    close_ctl: dict = None
    close_cycle: int = None


@dataclass
class Window:
    sector: int
    number: int
    index: int = 0
    data_bits: int = 0
    open_cycle: float = NEVER
    launch: float = NEVER
    issue: dict = field(default_factory=dict)
    t95: float = NEVER
    merge_start: float = NEVER
    word_cycles: list = field(default_factory=list)


def _ctl_get(ctl, name):
    return int(ctl.get(name, 0))


class DetModel:
    """Transaction-level model of swr_det with the branch metrics of swr_ddnp.

    Feed one call of step() per cycle, then call finish(). Loops are frozen: the
    DDNP tables are those built at each bank-load word.
    """

    def __init__(self, banks, parity_at_zero=0):
        self.banks = banks
        self.parity_at_zero = parity_at_zero
        self.data_words = 0
        self.llr_shift = 0
        self.start_state = 0
        self.tables = [None] * len(banks)
        self.sectors = []
        self.current = None

    # INPUT

    def load(self, bank):
        par = self.banks[bank]
        self.data_words = int(par["det"]["data_words"])
        self.llr_shift = int(par["det"]["llr_shift"])
        self.start_state = int(par["itr"]["sync_pattern"]) & 15
        self.tables[bank] = ddnp.Table.from_bank(par)

    def step(self, cycle, word=None, sync=None):
        """word: {"ctl": ctl dict, "smp": 8 codes}; sync: swr_sync_pos_t dict."""
        if word is not None and _ctl_get(word["ctl"], "valid"):
            ctl = word["ctl"]
            if _ctl_get(ctl, "bank_load"):
                self.load(_ctl_get(ctl, "bank"))
            if _ctl_get(ctl, "sos"):
                table = self.tables[_ctl_get(ctl, "bank")]
                self.current = Sector(len(self.sectors), dict(ctl), cycle, self.data_words, self.llr_shift,
                                      self.start_state, table)
                self.sectors.append(self.current)
            sector = self.current
            if sector is not None and sector.close_ctl is None:
                if not _ctl_get(ctl, "empty"):
                    samples = [wrap(int(v), 8) for v in word["smp"]]
                    erase = [(int(ctl.get("erase", 0)) >> lane) & 1 for lane in range(8)]
                    sector.words.append((cycle, samples, erase))
                self._take_sync(sector, cycle, sync)
                if _ctl_get(ctl, "close"):
                    sector.close_ctl = dict(ctl)
                    sector.close_cycle = cycle
                return
        if self.current is not None and self.current.close_ctl is None:
            self._take_sync(self.current, cycle, sync)

    @staticmethod
    def _take_sync(sector, cycle, sync):
        if sync is None or not int(sync.get("valid", 0)) or sector.sync is not None:
            return
        if int(sync["seq"]) != _ctl_get(sector.sos_ctl, "seq"):
            return
        sector.sync = (int(sync["word"]), int(sync["lane"]), cycle)

    # SECTOR ARITHMETIC

    def _bit_source(self, sector, bit):
        """(word number, lane) of a data bit."""
        word, lane = sector.sync[0], sector.sync[1]
        return word + (lane + bit) // 8, (lane + bit) % 8

    def _samples(self, sector, first, last):
        """Samples, erasures and arrival cycles of data bits first..last."""
        count = last - first + 1
        samples = np.zeros(count, np.int64)
        erase = np.zeros(count, np.int64)
        arrival = np.full(count, NEVER)
        for offset in range(count):
            word, lane = self._bit_source(sector, first + offset)
            if 0 <= word < len(sector.words):
                cycle, values, flags = sector.words[word]
                samples[offset] = values[lane]
                erase[offset] = flags[lane]
                arrival[offset] = cycle
        return samples, erase, arrival

    def _windows(self, sector):
        if sector.sync is None or sector.data_words == 0:
            return []
        total = 8 * sector.data_words
        first_missing = 8 * (len(sector.words) - sector.sync[0]) - sector.sync[1]
        windows = []
        for number in range(math.ceil(sector.data_words / 16)):
            if number == 0:
                opened = sector.sync[2] + 1
            else:
                word, _ = self._bit_source(sector, WINDOW_BITS * number - 34)
                if word >= len(sector.words):
                    break
                opened = sector.words[word][0] + 1
            window = Window(sector.index, number, open_cycle=opened)
            window.data_bits = max(0, min(WINDOW_BITS * (number + 1), total, first_missing) - WINDOW_BITS * number)
            windows.append(window)
        return windows

    def _decode(self, sector, windows):
        """Hard bits, LLRs and per-step requests of a sector's windows."""
        last_bit = WINDOW_BITS * (windows[-1].number + 1) + 31
        samples, erase, arrival = self._samples(sector, -2, last_bit)
        known = (arrival < NEVER) & (erase == 0)
        sent = np.where(erase == 1, 0, samples)
        table = sector.table
        bits = np.arange(0, last_bit + 1)
        bm2 = table.bm2(sent[bits + 2], sent[bits + 1], sent[bits])
        bm2[~known[2:]] = 0

        batch = len(windows)
        bm4 = np.zeros((batch, STEPS, 64), np.int64)
        for row, window in enumerate(windows):
            base = WINDOW_BITS * window.number - WARM_BITS
            first_step = WINDOW0_FIRST_STEP if window.number == 0 else 0
            steps = np.arange(first_step, STEPS)
            even = base + 2 * steps
            bm4[row, first_step:] = bm2[even][:, PATTERN_FIRST] + bm2[even + 1][:, PATTERN_SECOND]
            for step in range(first_step, STEPS):
                given = self.metric_sets.get((window.index, step))
                if given is not None:
                    bm4[row, step] = given

        results = {}
        for first_step in (WINDOW0_FIRST_STEP, 0):
            rows_of = [r for r, w in enumerate(windows) if (w.number == 0) == (first_step == WINDOW0_FIRST_STEP)]
            if not rows_of:
                continue
            start = np.array([sector.start_state if first_step else -1] * len(rows_of))
            metric, rows = forward(bm4[rows_of], start, sector.llr_shift, first_step)
            hard, soft = backward(metric, rows)
            for position, row in enumerate(rows_of):
                results[row] = (hard[position], soft[position])
        return samples, erase, arrival, results

    # OUTPUT

    def finish(self, metric_sets=None):
        """Expected decision words, closes, requests and window schedule.

        metric_sets can replace the metric set of any (window index, step), for runs
        in which the tables change while windows are in flight.
        """
        self.metric_sets = metric_sets or {}
        out = []
        closes = []
        requests = {engine: [] for engine in range(ENGINES)}
        schedule = []
        index = 0
        slot_free = [0] * SLOTS
        last_launch = -1
        merge_free = 0
        last_output = -1
        for sector in self.sectors:
            windows = self._windows(sector)
            for window in windows:
                window.index = index
                index += 1
            decoded = self._decode(sector, windows) if windows else None
            closed_ready = sector.close_cycle + ARRIVAL_DELAY if sector.close_ctl is not None else NEVER
            sector_words = []
            for row, window in enumerate(windows):
                samples, erase, arrival, results = decoded
                slot = window.index % SLOTS
                parity = (window.index // ENGINES) % 2
                earliest = max(window.open_cycle + 1, last_launch + 1, slot_free[slot])
                window.launch = self._next_parity(earliest, parity)
                last_launch = window.launch
                base = WINDOW_BITS * window.number - WARM_BITS
                first_step = WINDOW0_FIRST_STEP if window.number == 0 else 0
                cycle = window.launch
                for step in range(first_step, STEPS):
                    newest = base + 2 * step + 1
                    ready = min(arrival[newest + 2] + ARRIVAL_DELAY, closed_ready)
                    cycle = self._next_parity(max(cycle, ready), parity)
                    window.issue[step] = cycle
                    positions = base + 2 * step + np.arange(-2, 2)
                    blank = [arrival[p + 2] == NEVER or erase[p + 2] == 1 for p in positions]
                    zero_info = int(blank[2]) | (int(blank[3]) << 1)
                    requests[window.index % ENGINES].append({
                        "cycle": cycle + REQUEST_DELAY, "window": window.index, "step": step,
                        "bank": _ctl_get(sector.sos_ctl, "bank"),
                        "y": [0 if erase[p + 2] else int(samples[p + 2]) for p in positions],
                        "zero_info": zero_info})
                    cycle += 2
                window.t95 = window.issue[STEPS - 1]
                slot_free[slot] = window.t95 + SLOT_FREE_AFTER
                window.merge_start = max(window.t95 + MERGE_READY_AFTER, merge_free)
                hard, soft = results[row]
                words = math.ceil(window.data_bits / 8)
                for j in range(words):
                    cycle = window.merge_start + MERGE_OUTPUT_DELAY + j
                    word_number = 16 * window.number + j
                    word = self._data_word(sector, window, hard, soft, samples, erase, word_number)
                    word["cycle"] = cycle
                    window.word_cycles.append(cycle)
                    sector_words.append(word)
                # the merge takes one item a cycle, and a window without data words still takes one
                merge_free = window.merge_start + max(words, 1)
                schedule.append(window)
            if sector_words:
                sector_words[0]["ctl"]["sos"] = 1
                sector_words[0]["ctl"]["bank_load"] = _ctl_get(sector.sos_ctl, "bank_load")
            out.extend(sector_words)
            if sector_words:
                last_output = sector_words[-1]["cycle"]
            if sector.close_ctl is None:
                continue

            # the close word has an output cycle of its own, behind the sector's last window
            close = self._close_word(sector, not sector_words)
            # a close that reaches the detector after its sector's last window has left the merge passes alone
            close["cycle"] = max(sector.close_cycle + CLOSE_ALONE_DELAY, merge_free + MERGE_OUTPUT_DELAY,
                                 last_output + 1)
            merge_free = close["cycle"] - MERGE_OUTPUT_DELAY + 1
            out.append(close)
            last_output = close["cycle"]
            closes.append({"cycle": close["cycle"], "valid": 1, "bank": _ctl_get(sector.close_ctl, "bank"),
                           "seq": _ctl_get(sector.close_ctl, "seq")})
        return out, closes, requests, schedule

    def _next_parity(self, cycle, parity):
        cycle = int(cycle)
        return cycle if (cycle + self.parity_at_zero) % 2 == parity else cycle + 1

    def _data_word(self, sector, window, hard, soft, samples, erase, word_number):
        base = WINDOW_BITS * window.number - WARM_BITS
        last = WINDOW_BITS * window.number + window.data_bits
        word = {"hard": [0] * 8, "llr": [0] * 8, "y": [0] * 8, "erase": 0, "window": window.index,
                "rel": [0] * 8, "rel_bits": 0}
        for lane in range(8):
            bit = 8 * word_number + lane
            if bit >= last:
                continue
            position = bit - base
            value = int(hard[position])
            reliability = int(soft[position])
            flag = int(erase[bit + 2])
            word["hard"][lane] = value
            word["rel"][lane] = reliability
            word["rel_bits"] |= 1 << lane
            word["llr"][lane] = 0 if flag else (reliability if value else -reliability)
            word["y"][lane] = int(samples[bit + 2])
            word["erase"] |= flag << lane
        word["ctl"] = self._ctl(sector.sos_ctl, empty=0, close=0, erase=word["erase"])
        return word

    def _close_word(self, sector, alone):
        ctl = self._ctl(sector.close_ctl, empty=1, close=1, erase=0)
        ctl["sos"] = int(alone)
        ctl["bank_load"] = int(alone) & _ctl_get(sector.sos_ctl, "bank_load")
        return {"ctl": ctl, "hard": [0] * 8, "llr": [0] * 8, "y": [0] * 8, "erase": 0, "window": None,
                "rel": [0] * 8, "rel_bits": 0}

    @staticmethod
    def _ctl(source, empty, close, erase):
        return {"valid": 1, "empty": empty, "sos": 0, "bank_load": 0, "close": close,
                "bank": _ctl_get(source, "bank"), "seq": _ctl_get(source, "seq"),
                "snap_en": _ctl_get(source, "snap_en"), "status": int(source.get("status", 0)),
                "erase": erase, "dend": 0, "lane": 0, "preamble": 0, "abort": 0, "servo": 0}
