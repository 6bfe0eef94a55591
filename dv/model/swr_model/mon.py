import math
from dataclasses import dataclass, field

LANES = 8
STORE_DEPTH = 16
SEQ_COUNT = 256                         # sector sequence numbers wrap here
WRITE_DELAY = 7                         # store write after the close on eq_loop_fb
CAPTURE_DELAY = 1                       # capture after the close on det_dec_word
LIVE_DELAY = 2                          # live set after the close on det_dec_word
REL_MAX = 31
BIN_LOW = (0, 1, 2, 4, 8, 12, 16, 31)   # smallest reliability of each bin
SNR_W = 16


# LOG TABLE


def _round_half_up(value):
    return int(math.floor(value + 0.5))


POSITION = [_round_half_up(160 * p * math.log10(2)) for p in range(32)]
FRACTION = [_round_half_up(160 * math.log10(1 + (2 * f + 1) / 64)) for f in range(32)]


def log_point(value):
    """Leading-one position and the five bits below it; zero is taken as one."""
    value = max(int(value), 1)
    position = value.bit_length() - 1
    aligned = value << 5 >> position if position <= 5 else value >> (position - 5)
    return position, aligned - 32


def log160(value):
    position, fraction = log_point(value)
    return POSITION[position] + FRACTION[fraction]


def wrap_snr(value):
    value &= (1 << SNR_W) - 1
    return value - (1 << SNR_W) if value >> (SNR_W - 1) else value


def snr_estimate(signal_db, errors, sse):
    if not errors:
        return 0
    return wrap_snr(signal_db + log160(errors) - log160(sse))


def bin_of(reliability):
    return max(index for index, low in enumerate(BIN_LOW) if reliability >= low)


# RESULT SET


@dataclass
class ResultSet:
    seq: int = 0
    bank: int = 0
    valid: int = 0
    mse_lost: int = 0
    sse: int = 0
    errors: int = 0
    snr: int = 0
    bits: int = 0
    low: int = 0
    thresh: int = 0
    bins: list = field(default_factory=lambda: [0] * len(BIN_LOW))
    cycle: int = None     # first cycle in which the set is live

    def registers(self):
        """Register words by name, as the interface document packs them."""
        words = {
            "MON_SEQ": self.seq | self.bank << 8 | self.valid << 16 | self.mse_lost << 17,
            "MON_SSE": self.sse,
            "MON_COUNT": self.errors | self.bits << 16,
            "MON_SNR": self.snr & 0xFFFF,
            "MON_MARGIN": self.low | self.thresh << 16,
        }
        for pair in range(len(BIN_LOW) // 2):
            words[f"MON_HIST{pair}"] = self.bins[2 * pair] | self.bins[2 * pair + 1] << 16
        return words


# ERROR SUMS


@dataclass
class ErrorSums:
    sse: int = 0
    errors: int = 0
    past_end: bool = False


def at_or_behind(seq, latest):
    """Whether sector seq is latest or older, taking the nearer way round the wrap."""
    return (latest - seq) % SEQ_COUNT < SEQ_COUNT // 2


def data_lanes(ctl, past_end):
    """Lanes of an eq_loop_fb word that count as data lanes."""
    if not ctl.get("valid", 0) or ctl.get("empty", 0) or ctl.get("servo", 0) or ctl.get("preamble", 0):
        return []
    if past_end:
        return []
    erase = int(ctl.get("erase", 0))
    last = int(ctl.get("lane", 0)) if ctl.get("dend", 0) else LANES - 1
    return [lane for lane in range(last + 1) if not (erase >> lane) & 1]


class Monitor:
    """Transaction model of the monitor over the loop feedback words and the decision stream.

    ``run`` takes the words of eq_loop_fb as (cycle, swr_fb_word_t dict) and of
    det_dec_word as dicts with cycle, ctl, rel and rel_bits, and returns the
    result sets captured so far, one per close word on the decision stream. A
    later call with later words goes on from the store and the latest capture
    that the earlier calls left.
    """

    def __init__(self, banks):
        self.banks = banks
        self.margin_thresh = 0
        self.signal_db = 0
        self.sums = ErrorSums()
        self.store = []           # (seq, sse, errors, log ratio), oldest first
        self.lost_until = None    # sequence number whose capture ends the lost state
        self.captured = None      # sequence number of the latest capture
        self.bits = 0
        self.low = 0
        self.bins = [0] * len(BIN_LOW)
        self.events = []          # (cycle, kind, seq) of each store write, discard, drop and capture
        self.results = []

    def run(self, feedback, decisions):
        writes = self._closed_sums(feedback)
        captures = self._closed_counts(decisions)

        # store operations by port cycle, the capture ahead of the write in a shared cycle
        operations = [(cycle + CAPTURE_DELAY, 0, order, item) for order, (cycle, item) in enumerate(captures)]
        operations += [(cycle + WRITE_DELAY, 1, order, item) for order, (cycle, item) in enumerate(writes)]
        operations.sort(key=lambda operation: operation[:3])
        held, current = len(self.store), None
        for cycle, kind, _, item in operations:
            if cycle != current:
                held, current = len(self.store), cycle
            if kind == 0:
                self._capture(cycle, *item)
            else:
                self._write(cycle, item, held >= STORE_DEPTH)
        return self.results

    # EQUALIZER ERRORS

    def _closed_sums(self, feedback):
        """Store entries of the sectors with data lanes, each with the cycle of its close word."""
        entries = []
        for cycle, word in sorted(feedback, key=lambda item: item[0]):
            ctl = word["ctl"]
            if not ctl.get("valid", 0):
                continue
            if ctl.get("sos", 0):
                self.sums = ErrorSums()
            sums = self.sums
            for lane in data_lanes(ctl, sums.past_end):
                sums.sse += int(word["err"][lane]) ** 2
                sums.errors += 1
            if ctl.get("dend", 0):
                sums.past_end = True
            if ctl.get("close", 0) and sums.errors:
                ratio = log160(sums.errors) - log160(sums.sse)
                entries.append((cycle, (int(ctl["seq"]), sums.sse, sums.errors, ratio)))
        return entries

    def _write(self, cycle, entry, full):
        # Sums that the discard rule takes are not counted as dropped, even when the store is full.
        seq = entry[0]
        if self.captured is not None and at_or_behind(seq, self.captured):
            self.events.append((cycle, "discard", seq))
        elif full:
            self.events.append((cycle, "drop", seq))
            self.lost_until = seq
        else:
            self.events.append((cycle, "write", seq))
            self.store.append(entry)

    # DECISIONS

    def _closed_counts(self, decisions):
        """Result sets with the counts after each close word, its cycle and the signal_db in use."""
        closes = []
        for _, word in sorted(enumerate(decisions), key=lambda item: (self._cycle_of(item[1]), item[0])):
            ctl = word["ctl"]
            if not ctl.get("valid", 0):
                continue
            if ctl.get("bank_load", 0):
                mon = self.banks[int(ctl["bank"])]["mon"]
                self.margin_thresh = int(mon["margin_thresh"])
                self.signal_db = int(mon["signal_db"])
            if ctl.get("sos", 0):
                self.bits, self.low = 0, 0
                self.bins = [0] * len(BIN_LOW)
            erase = int(ctl.get("erase", 0))
            for lane in range(LANES):
                if not (int(word.get("rel_bits", 0)) >> lane) & 1 or (erase >> lane) & 1:
                    continue
                reliability = int(word["rel"][lane])
                self.bits += 1
                self.bins[bin_of(reliability)] += 1
                self.low += int(reliability < self.margin_thresh)
            if ctl.get("close", 0):
                cycle = word["cycle"]
                result = ResultSet(seq=int(ctl["seq"]), bank=int(ctl["bank"]), valid=1, bits=self.bits,
                                   low=self.low, thresh=self.margin_thresh, bins=list(self.bins),
                                   cycle=cycle + LIVE_DELAY)
                closes.append((cycle, (result, self.signal_db)))
        return closes

    @staticmethod
    def _cycle_of(word):
        if word.get("cycle") is None:
            raise ValueError("a decision word without its det_dec_word cycle")
        return word["cycle"]

    def _capture(self, cycle, result, signal_db):
        seq = result.seq
        if self.store and self.store[0][0] == seq:
            _, sse, errors, ratio = self.store.pop(0)
            result.sse, result.errors = sse, errors
            result.snr = wrap_snr(signal_db + ratio)
            self.events.append((cycle, "take", seq))
        else:
            self.events.append((cycle, "miss", seq))
            result.mse_lost = int(self.lost_until is not None)
        if self.lost_until == seq:
            self.lost_until = None
        self.captured = seq
        self.results.append(result)


def results_of(banks, chain_result):
    """Result sets of a chain model run, one per sector close."""
    return Monitor(banks).run(chain_result.feedback, chain_result.decisions)
