from dataclasses import dataclass, field

from .fixed import floor_shift, round_shift, sat

LANES = 8
TAPS = 10
LOOKAHEAD = 3
HISTORY = 6
FIXED_TAPS = (3, 4)
FIR_ACC_W = 22
TGT_ACC_W = 20
UPDATE_DELAY = 9        # emit cycle to the accumulator edge
DET_DELAY = 4           # emit cycle to eq_det_word
FB_DELAY = 6            # emit cycle to eq_loop_fb


def level(bit):
    return 1 if bit else -1


def transition_class(bits, m):
    """(sign, class) of a transition into bits[m], or (0, None).

    Class 4p + r - 1 with p = 1 for a rising transition and r the run before it,
    counted over at most four bits.
    """
    if bits[m] == bits[m - 1]:
        return 0, None
    run = 1
    while run < 4 and bits[m - 1 - run] == bits[m - 1]:
        run += 1
    rising = 1 if bits[m] else 0
    return (1 if rising else -1), 4 * rising + run - 1


def correction_table(estimates, g1, g2):
    return [(round_shift(256 * d, 11), round_shift(g1 * d, 11), round_shift(g2 * d, 11)) for d in estimates]


# WORD SCHEDULE


def emit_schedule(words):
    """Emit cycle and look-ahead of each arriving word.

    ``words`` is a list of (arrival cycle, ctl dict, samples) in arrival order.
    Returns a list of (emit cycle, look-ahead samples) in the same order.
    """
    schedule = [None] * len(words)
    waiting = None
    for index, (cycle, ctl, samples) in enumerate(words):
        if waiting is not None:
            ahead = [0] * LOOKAHEAD if (ctl["empty"] or ctl["sos"]) else list(samples[:LOOKAHEAD])
            schedule[waiting] = (cycle, ahead)
            waiting = None
        if ctl["empty"] or ctl["close"]:
            schedule[index] = (cycle + 1, [0] * LOOKAHEAD)
        else:
            waiting = index
    if waiting is not None:
        schedule[waiting] = (None, [0] * LOOKAHEAD)
    return schedule


# EQUALIZER


@dataclass
class Equalizer:
    """Transaction model of the equalizer with its cycle-exact adaptation delay.

    ``banks`` holds three unpacked swr_bank_t dicts. ``lts_updates`` is a list of
    (cycle, bank, estimates) for lts_eq_est.
    """

    banks: list
    lts_updates: list = field(default_factory=list)
    acc_fir: list = field(default_factory=lambda: [0] * TAPS)
    acc_tgt: list = field(default_factory=lambda: [0, 0])
    estimates: list = field(default_factory=lambda: [0] * 8)
    lms_en: int = 0
    tgt_en: int = 0
    lms_shift: int = 0
    tgt_shift: int = 0
    fir_history: list = field(default_factory=lambda: [0] * HISTORY)  # oldest first
    bit_history: list = field(default_factory=lambda: [0] * HISTORY)
    sos_events: list = field(default_factory=list)     # (emit cycle, seq)
    param_events: list = field(default_factory=list)   # (load edge, lms_en, tgt_en, lms_shift, tgt_shift)
    tag: int = 0
    pending: list = field(default_factory=list)
    tgt_updates: list = field(default_factory=list)
    snapshots: list = field(default_factory=list)

    @property
    def fir(self):
        return [floor_shift(acc, 12) for acc in self.acc_fir]

    @property
    def target(self):
        return [floor_shift(acc, 10) for acc in self.acc_tgt]

    # SCHEDULED STATE

    def _sos_seq_at(self, cycle):
        seq = None
        for emit, sos_seq in self.sos_events:
            if emit < cycle:
                seq = sos_seq
        return seq

    def _params_at(self, cycle):
        params = (0, 0, 0, 0)
        for edge, *values in self.param_events:
            if edge < cycle:
                params = tuple(values)
        return params

    def _advance(self, cycle, load_edge=None):
        """Apply updates at edges before ``cycle``, and drop those at a load edge."""
        due = sorted((item for item in self.pending if item[0] < cycle), key=lambda item: item[0])
        self.pending = [item for item in self.pending if item[0] >= cycle]
        for edge, seq, gradient_fir, gradient_tgt in due:
            if edge == load_edge or self._sos_seq_at(edge) != seq:
                continue
            lms_en, tgt_en, lms_shift, tgt_shift = self._params_at(edge)
            if lms_en:
                for tap in range(TAPS):
                    if tap not in FIXED_TAPS:
                        step = floor_shift(gradient_fir[tap], lms_shift)
                        self.acc_fir[tap] = sat(self.acc_fir[tap] - step, FIR_ACC_W)
            if tgt_en:
                before = self.target
                for index in range(2):
                    step = floor_shift(gradient_tgt[index], tgt_shift)
                    self.acc_tgt[index] = sat(self.acc_tgt[index] + step, TGT_ACC_W)
                if self.target != before:
                    self.tgt_updates.append({"cycle": edge + 1, "bank": self.tag, "tgt": self.target})

    def _lts_at(self, cycle):
        for update_cycle, bank, estimates in self.lts_updates:
            if self._lts_seen <= update_cycle < cycle and bank == self._tag_at(update_cycle):
                self.estimates = [signed_byte(est) for est in estimates]
        self._lts_seen = cycle

    def _tag_at(self, cycle):
        tag = 0
        for emit, bank in self._tag_events:
            if emit < cycle:
                tag = bank
        return tag

    # WORDS

    def run(self, words):
        """Equalize a list of (arrival cycle, ctl dict, samples); returns emitted words."""
        self._lts_seen = -1
        self._tag_events = []
        out = []
        schedule = emit_schedule(words)
        for (arrival, ctl, samples), (emit, ahead) in zip(words, schedule):
            if emit is None:
                break
            out.append(self._emit(emit, ctl, list(samples), ahead))
        self._advance(float("inf"))
        return out

    def _emit(self, emit, ctl, samples, ahead):
        self._advance(emit)
        self._lts_at(emit)
        if ctl["bank_load"]:
            self._load(emit, ctl["bank"])
        if ctl["sos"]:
            self.sos_events.append((emit, ctl["seq"]))
            self._tag_events.append((emit, ctl["bank"]))
            self.tag = ctl["bank"]
            self.fir_history = [0] * HISTORY
            self.bit_history = [0] * HISTORY

        fir, (g1, g2) = self.fir, self.target
        result = {"emit": emit, "ctl": ctl, "y": [0] * LANES, "ahat": 0, "err": [0] * LANES, "fir": fir, "tgt": [g1, g2]}
        if ctl["close"] and ctl["snap_en"]:
            self.snapshots.append({"cycle": emit + 1, "seq": ctl["seq"], "bank": ctl["bank"], "fir": fir, "tgt": [g1, g2]})
        if ctl["empty"]:
            return result

        # filter
        extended = self.fir_history + samples + list(ahead)
        windows = [[extended[HISTORY + n + 3 - tap] for tap in range(TAPS)] for n in range(LANES)]
        y = [sat(round_shift(sum(f * v for f, v in zip(fir, window)), 8), 8) for window in windows]

        # slicer
        bits = list(self.bit_history)
        for n in range(LANES):
            threshold = g1 * level(bits[-1]) + g2 * level(bits[-2])
            bits.append(1 if 16 * y[n] >= threshold else 0)

        # expected sample with the transition-shift correction
        table = correction_table(self.estimates, g1, g2)
        errors = []
        for n in range(LANES):
            m = HISTORY + n
            correction = 0
            for age in range(3):
                sign, klass = transition_class(bits, m - age)
                if sign:
                    correction += sign * table[klass][age]
            target_part = round_shift(256 * level(bits[m]) + g1 * level(bits[m - 1]) + g2 * level(bits[m - 2]), 4)
            errors.append(sat(y[n] - (target_part - correction), 9))

        new_bits = bits[HISTORY:]
        result["y"] = y
        result["ahat"] = sum(bit << n for n, bit in enumerate(new_bits))
        result["err"] = errors

        # gradients for the delayed update
        if not (ctl["servo"] or ctl["preamble"] or ctl["erase"]):
            gradient_fir = [sum(errors[n] * windows[n][tap] for n in range(LANES)) for tap in range(TAPS)]
            gradient_tgt = [
                sum(errors[n] * level(bits[HISTORY + n - lag]) for n in range(LANES)) for lag in (1, 2)
            ]
            self.pending.append((emit + UPDATE_DELAY, ctl["seq"], gradient_fir, gradient_tgt))

        self.fir_history = samples[-HISTORY:]
        self.bit_history = bits[-HISTORY:]
        return result

    def _load(self, emit, bank_index):
        bank = self.banks[bank_index]
        eq = bank["eq"]
        self._advance(emit + 1, load_edge=emit)
        self.acc_fir = [tap_value(tap) << 12 for tap in eq["fir"]]
        self.acc_tgt = [tap_value(tap) << 10 for tap in eq["tgt"]]
        self.estimates = [signed_byte(est) for est in bank["lts"]["est"]]
        self.param_events.append((emit, eq["lms_en"], eq["tgt_en"], eq["lms_shift"], eq["tgt_shift"]))


def tap_value(field_value):
    """A 10-bit two's complement field as a signed integer."""
    field_value &= 0x3FF
    return field_value - 0x400 if field_value & 0x200 else field_value


def signed_byte(value):
    value &= 0xFF
    return value - 0x100 if value & 0x80 else value
