import heapq
from dataclasses import dataclass, field

from .fixed import floor_shift, round_shift, sat

LANES = 8
TAPS = 10
LOOKAHEAD = 3
HISTORY = 6
FIXED_TAPS = (3, 4)
FIR_ACC_W = 22
TGT_ACC_W = 20
SLICE_DELAY = 2         # emit to the slicer's target read
DET_DELAY = 4           # emit to eq_det_word, and to the second holding register
FB_DELAY = 3            # release to eq_loop_fb
UPDATE_DELAY = 6        # release to the accumulator edge
BANKS = 3


def level(bit):
    return 1 if bit else -1


def transition_class(bits, i):
    """(sign, class) of a transition into bits[i], or (0, None).

    Class 4 pol + min(run, 4) - 1, with pol 0 for a rising transition and run
    counted over bits i-1 to i-4.
    """
    if bits[i] == bits[i - 1]:
        return 0, None
    run = 1
    while run < 4 and bits[i - 1 - run] == bits[i - 1]:
        run += 1
    rising = bool(bits[i])
    return (1 if rising else -1), 4 * (0 if rising else 1) + run - 1


def signed_field(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# WORD SCHEDULE


def hold_schedule(arrivals):
    """Leave cycle and look-ahead flag of each word through a one-word holding register.

    ``arrivals`` is a list of (cycle, ctl dict). A word with samples waits for the
    next word and takes its look-ahead unless that word is control-only or has
    sos. A control-only or close word leaves the cycle after it arrived.
    """
    schedule = [None] * len(arrivals)
    waiting = None
    for index, (cycle, ctl) in enumerate(arrivals):
        if waiting is not None:
            schedule[waiting] = (cycle, not (ctl["empty"] or ctl["sos"]))
            waiting = None
        if ctl["empty"] or ctl["close"]:
            schedule[index] = (cycle + 1, False)
        else:
            waiting = index
    return schedule


@dataclass
class Word:
    ctl: dict
    samples: list
    emit: int = None
    ahead: bool = False
    release: int = None
    ahead_out: bool = False
    y: list = field(default_factory=lambda: [0] * LANES)
    bits: list = field(default_factory=list)      # decisions with six of history in front
    err: list = field(default_factory=lambda: [0] * LANES)
    windows: list = None
    fir: list = None

    @property
    def ahat(self):
        return sum(bit << n for n, bit in enumerate(self.bits[HISTORY:]))

    @property
    def det_cycle(self):
        return self.emit + DET_DELAY

    @property
    def fb_cycle(self):
        return self.release + FB_DELAY


# EQUALIZER


class Equalizer:
    """Cycle-timed model of the equalizer.

    ``banks`` holds three unpacked swr_bank_t dicts. ``run`` takes every word that
    reaches ``itr_eq_word`` as (cycle, ctl dict, samples) and ``lts_updates`` as
    (cycle, bank, estimates) for ``lts_eq_est``.
    """

    def __init__(self, banks):
        self.banks = banks
        self.acc_fir = [0] * TAPS
        self.acc_tgt = [[0, 0] for _ in range(BANKS)]
        self.estimates = [[0] * 8 for _ in range(BANKS)]
        self.kernels = [[0] * 4 for _ in range(BANKS)]
        self.lms_en = self.tgt_en = self.lms_shift = self.tgt_shift = 0
        self.sos_seq = None
        self.fir_history = [0] * HISTORY
        self.bit_history = [0] * HISTORY
        self.v_history = [-256, -256]
        self.tgt_updates = []
        self.snapshots = []

    def fir(self):
        return [floor_shift(acc, 12) for acc in self.acc_fir]

    def target(self, bank):
        return [floor_shift(acc, 10) for acc in self.acc_tgt[bank]]

    def run(self, words, lts_updates=()):
        arrivals = [(cycle, ctl) for cycle, ctl, _ in words]
        words = [Word(ctl, list(samples)) for _, ctl, samples in words]
        for word, leave in zip(words, hold_schedule(arrivals)):
            if leave:
                word.emit, word.ahead = leave
        emitted = [word for word in words if word.emit is not None]
        slicer_out = [(word.emit + DET_DELAY, word.ctl) for word in emitted]
        for word, leave in zip(emitted, hold_schedule(slicer_out)):
            if leave:
                word.release, word.ahead_out = leave
        load_edges = {word.emit for word in emitted if word.ctl["bank_load"]}

        # reads in a cycle (phase 0) come before its closing edge (phases 1 to 3)
        events = []
        for order, word in enumerate(emitted):
            following = words[order + 1] if order + 1 < len(words) else None
            events.append((word.emit, 0, order, "filter", word, following))
            events.append((word.emit + SLICE_DELAY, 0, order, "slice", word, None))
            if word.release is not None:
                events.append((word.release, 0, order, "error", word, following))
            if word.ctl["sos"]:
                events.append((word.emit, 3, order, "sos", word, None))
            if word.ctl["bank_load"]:
                events.append((word.emit, 3, order, "load", word, None))
        for order, (cycle, bank, estimates) in enumerate(lts_updates):
            events.append((cycle, 2, order, "lts", bank, estimates))
        heapq.heapify(events)

        while events:
            cycle, phase, order, kind, first, second = heapq.heappop(events)
            if kind == "filter":
                self._filter(first, second)
            elif kind == "slice":
                self._slice(first)
            elif kind == "error":
                gradients = self._error(first, second)
                if gradients:
                    heapq.heappush(events, (first.release + UPDATE_DELAY, 1, order, "update", first, gradients))
            elif kind == "update":
                # a load wins over an update at the same edge
                if cycle not in load_edges:
                    self._update(cycle, first, second)
            elif kind == "lts":
                self.estimates[first] = [signed_field(est, 8) for est in second]
            elif kind == "sos":
                self.sos_seq = first.ctl["seq"]
            elif kind == "load":
                self._load(first.ctl["bank"])
        return emitted

    # STAGES

    def _filter(self, word, following):
        ctl = word.ctl
        if ctl["bank_load"]:
            fir = [signed_field(tap, 10) for tap in self.banks[ctl["bank"]]["eq"]["fir"]]
        else:
            fir = self.fir()
        word.fir = fir
        if ctl["close"] and ctl["snap_en"]:
            self.snapshots.append(
                {"cycle": word.emit + 1, "seq": ctl["seq"], "bank": ctl["bank"], "fir": fir,
                 "tgt": self.target(ctl["bank"])}
            )
        if ctl["sos"]:
            self.fir_history = [0] * HISTORY
        if ctl["empty"]:
            return
        ahead = list(following.samples[:LOOKAHEAD]) if word.ahead else [0] * LOOKAHEAD
        extended = self.fir_history + word.samples + ahead
        word.windows = [[extended[HISTORY + n + 3 - tap] for tap in range(TAPS)] for n in range(LANES)]
        word.y = [sat(round_shift(sum(f * v for f, v in zip(fir, window)), 8), 8) for window in word.windows]
        self.fir_history = word.samples[-HISTORY:]

    def _slice(self, word):
        ctl = word.ctl
        if ctl["sos"]:
            self.bit_history = [0] * HISTORY
        if ctl["empty"]:
            word.bits = list(self.bit_history) + [0] * LANES
            return
        g1, g2 = self.target(ctl["bank"])
        bits = list(self.bit_history)
        for n in range(LANES):
            threshold = g1 * level(bits[-1]) + g2 * level(bits[-2])
            bits.append(1 if 16 * word.y[n] >= threshold else 0)
        word.bits = bits
        self.bit_history = bits[-HISTORY:]

    def _error(self, word, following):
        ctl = word.ctl
        if ctl["sos"]:
            self.v_history = [-256, -256]
        if ctl["empty"]:
            return None
        bank = ctl["bank"]
        estimates = self.estimates[bank]
        k0, k1, k2, k3 = self.kernels[bank]
        g1, g2 = self.target(bank)
        bits = word.bits
        if word.ahead_out:
            bits = bits + [following.bits[HISTORY]]

        def shift(i):
            if i >= len(bits):
                return 0
            sign, klass = transition_class(bits, i)
            return sign * estimates[klass] if sign else 0

        levels = [256 * level(bits[HISTORY + n]) - shift(HISTORY + n) - shift(HISTORY + n + 1) for n in range(LANES)]
        corrections = [k0 * shift(i + 1) + k1 * shift(i) + k2 * shift(i - 1) + k3 * shift(i - 2)
                       for i in range(HISTORY, HISTORY + LANES)]
        v = self.v_history + levels
        expected = [256 * v[n + 2] + g1 * v[n + 1] + g2 * v[n] - 4 * corrections[n] for n in range(LANES)]
        word.err = [sat(word.y[n] - round_shift(expected[n], 12), 9) for n in range(LANES)]
        self.v_history = levels[-2:]

        if ctl["servo"] or ctl["preamble"] or ctl["erase"]:
            return None
        gradient_fir = [sum(word.err[n] * word.windows[n][tap] for n in range(LANES)) for tap in range(TAPS)]
        gradient_tgt = [
            sum(word.err[n] * level(word.bits[HISTORY + n - lag]) for n in range(LANES)) for lag in (1, 2)
        ]
        return gradient_fir, gradient_tgt

    def _update(self, edge, word, gradients):
        ctl = word.ctl
        if ctl["seq"] != self.sos_seq:
            return
        gradient_fir, gradient_tgt = gradients
        if self.lms_en:
            for tap in range(TAPS):
                if tap not in FIXED_TAPS:
                    step = floor_shift(gradient_fir[tap], self.lms_shift)
                    self.acc_fir[tap] = sat(self.acc_fir[tap] - step, FIR_ACC_W)
        if self.tgt_en:
            bank = ctl["bank"]
            before = self.target(bank)
            for index in range(2):
                step = floor_shift(gradient_tgt[index], self.tgt_shift)
                self.acc_tgt[bank][index] = sat(self.acc_tgt[bank][index] + step, TGT_ACC_W)
            if self.target(bank) != before:
                self.tgt_updates.append({"cycle": edge + 1, "bank": bank, "tgt": self.target(bank)})

    def _load(self, bank_index):
        bank = self.banks[bank_index]
        eq = bank["eq"]
        self.acc_fir = [signed_field(tap, 10) << 12 for tap in eq["fir"]]
        self.acc_tgt[bank_index] = [signed_field(tap, 10) << 10 for tap in eq["tgt"]]
        self.estimates[bank_index] = [signed_field(est, 8) for est in bank["lts"]["est"]]
        self.kernels[bank_index] = [signed_field(tap, 6) for tap in bank["lts"]["kernel"]]
        self.lms_en, self.tgt_en = eq["lms_en"], eq["tgt_en"]
        self.lms_shift, self.tgt_shift = eq["lms_shift"], eq["tgt_shift"]
