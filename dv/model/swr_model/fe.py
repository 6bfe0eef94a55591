from dataclasses import dataclass, field

from .fixed import CTL, floor_shift, round_shift, sat

LANES = 8
LATENCY = 5
BASE_W = 20
GAIN_MAX = (1 << 24) - 1
QUIET_LANES = 6          # lanes whose bits i+1 and i+2 lie in the word


# DATAPATH


def restore(sample, baseline):
    """Baseline subtraction, 1/4 ADC LSB out."""
    return sat(round_shift(64 * int(sample) - baseline, 4), 8)


def asym_weight(gain, alpha):
    return round_shift(gain * alpha, 8)


def correct_sample(sample, baseline, gain, weight):
    """One sample through the pipeline with the register values it meets."""
    d = restore(sample, baseline)
    return sat(round_shift(64 * gain * d + weight * d * d, 16), 8)


def correct_word(samples, baseline, gain, alpha, weight=None):
    weight = asym_weight(gain, alpha) if weight is None else weight
    return [correct_sample(a, baseline, gain, weight) for a in samples]


# LOOPS AND WORDS


def quiet_lanes(previous, bits, preamble):
    """q of each lane: every lane of a preamble word, else lanes 0 to 5 whose bits i-3 to i+2 agree.

    ``previous`` holds the decisions of lanes 5 to 7 of the last returned word
    with samples.
    """
    if preamble:
        return [1] * LANES
    span = list(previous) + list(bits)
    return [int(lane < QUIET_LANES and len(set(span[lane:lane + 6])) == 1) for lane in range(LANES)]


@dataclass
class FeParams:
    asym_alpha: int = 0
    base_en: int = 0
    gain_en: int = 0
    base_shift: int = 0
    gain_shift: int = 0
    base_shift_data: int = 0
    gain_shift_data: int = 0
    base_init: int = 0
    gain_init: int = 1024

    @classmethod
    def from_bank(cls, bank):
        fe = bank["fe"]
        return cls(
            asym_alpha=fe["asym_alpha"],
            base_en=fe["base_en"],
            gain_en=fe["gain_en"],
            base_shift=fe["base_shift"],
            gain_shift=fe["gain_shift"],
            base_shift_data=fe["base_shift_data"],
            gain_shift_data=fe["gain_shift_data"],
            base_init=fe["base_init"],
            gain_init=fe["gain_init"],
        )


@dataclass
class FrontEnd:
    """Cycle-level front end: words, datapath, loops and snapshot.

    ``banks`` is a list of three unpacked swr_bank_t dicts. Call ``cycle`` once per
    clock with the registered inputs of that cycle, and ``feedback`` with every
    returned word and its cycle before the cycle in which it arrives has passed.
    """

    banks: list
    params: FeParams = field(default_factory=FeParams)
    acc_b: int = 0
    acc_g: int = 1024 << 12
    in_sector: bool = False
    servo_prev: int = 0
    seq: int = 0
    started: bool = False
    bank: int = 0
    snap_en: int = 0
    bank_miss: int = 0
    bank_load: int = 0
    pending: list = field(default_factory=list)   # (edge cycle, kind, value, seq, data word)
    last_bits: list = field(default_factory=lambda: [0, 0, 0])  # decisions of lanes 5 to 7 of the last word
    start_history: list = field(default_factory=list)  # (edge cycle, seq, acc_b, acc_g)
    snapshots: list = field(default_factory=list)

    @property
    def baseline(self):
        return floor_shift(self.acc_b, 8)

    @property
    def gain(self):
        return self.acc_g >> 12

    def _advance(self, cycle):
        """Apply every loop update and snapshot due at an edge before ``cycle``."""
        due = sorted((item for item in self.pending if item[0] < cycle), key=lambda item: (item[0], item[1] == "snap"))
        self.pending = [item for item in self.pending if item[0] >= cycle]
        for edge, kind, value, seq, data in due:
            if kind == "snap":
                self._snapshot(edge, seq, value)
                continue
            if self._seq_at(edge) != seq:
                continue
            params = self.params
            if kind == "base" and params.base_en:
                if not data:
                    self.acc_b = sat(self.acc_b + floor_shift(value << 8, params.base_shift), BASE_W)
                elif params.base_shift_data:
                    self.acc_b = sat(self.acc_b + floor_shift(value << 8, params.base_shift_data), BASE_W)
            elif kind == "gain" and params.gain_en:
                if not data:
                    step = floor_shift(value << 8, params.gain_shift)
                elif params.gain_shift_data:
                    step = floor_shift(value << 12, params.gain_shift_data)
                else:
                    continue
                self.acc_g = min(max(self.acc_g - step, 0), GAIN_MAX)

    def feedback(self, cycle, word):
        """Schedule the loop update of a returned swr_fb_word_t (unpacked dict).

        Every returned word must be given before ``cycle(cycle + 2)`` is called.
        """
        ctl = word["ctl"]
        if not ctl["valid"]:
            return
        edge = cycle + 2
        if ctl["close"] and ctl["snap_en"]:
            self.pending.append((edge, "snap", ctl["bank"], ctl["seq"], 0))
        if ctl["empty"]:
            return
        bits = [(word["ahat"] >> lane) & 1 for lane in range(LANES)]
        counted = quiet_lanes(self.last_bits, bits, ctl["preamble"])
        self.last_bits = bits[-3:]
        if ctl["servo"] or ctl["erase"]:
            return
        errors = [sat(e, 9) for e in word["err"]]
        signs = [1 if bit else -1 for bit in bits]
        total = sum(q * e for q, e in zip(counted, errors))
        signed = sum(q * s * e for q, s, e in zip(counted, signs, errors))
        data = 0 if ctl["preamble"] else 1
        self.pending.append((edge, "base", total, ctl["seq"], data))
        self.pending.append((edge, "gain", signed, ctl["seq"], data))

    def _seq_at(self, edge):
        """Sequence number of the last sector started before the cycle ``edge``."""
        seq = None
        for start_cycle, start_seq, _, _ in self.start_history:
            if start_cycle < edge:
                seq = start_seq
        return seq

    def _snapshot(self, edge, seq, bank):
        if self._seq_at(edge) == seq:
            values = (self.baseline, self.gain)
        else:
            # the state at the start of the sector that followed it, however many started since
            starts = [index for index, item in enumerate(self.start_history) if item[0] < edge and item[1] == seq]
            following = self.start_history[starts[-1] + 1]
            values = (floor_shift(following[2], 8), following[3] >> 12)
        self.snapshots.append({"cycle": edge + 1, "seq": seq, "bank": bank, "base": values[0], "gain": values[1]})

    def cycle(self, cycle, adc_valid, adc, read_gate, servo_gate, sector=None, erase=0):
        """One clock. Returns the output word (ctl dict, samples) or None.

        The word appears on fe_itr_word LATENCY cycles later. ``sector`` is the
        unpacked swr_sector_t of the cycle.
        """
        self._advance(cycle + 1)
        word = None
        if sector and sector["start"]:
            self._start(cycle, sector)
            word = self._word(adc_valid, adc, servo_gate, erase, sos=1)
        elif self.in_sector and read_gate:
            if adc_valid or servo_gate != self.servo_prev:
                word = self._word(adc_valid, adc, servo_gate, erase)
        elif self.in_sector:
            word = self._word(0, [0] * LANES, servo_gate, 0, abort=1)
            self.in_sector = False
        self.servo_prev = servo_gate
        return word

    def _start(self, cycle, sector):
        self.start_history.append((cycle, sector["seq"], self.acc_b, self.acc_g))
        self.started = True
        self.in_sector = True
        self.seq = sector["seq"]
        self.bank = sector["bank"]
        self.snap_en = sector["snap_en"]
        self.bank_miss = sector["bank_miss"]
        self.bank_load = sector["bank_load"]
        if sector["bank_load"]:
            self.params = FeParams.from_bank(self.banks[sector["bank"]])
            self.acc_b = self.params.base_init << 8
            self.acc_g = self.params.gain_init << 12

    def _word(self, adc_valid, adc, servo, erase, sos=0, abort=0):
        ctl = CTL.zero()
        ctl.update(
            valid=1,
            empty=0 if adc_valid else 1,
            bank=self.bank,
            bank_load=self.bank_load if sos else 0,
            sos=sos,
            servo=servo,
            abort=abort,
            seq=self.seq,
            snap_en=self.snap_en,
            erase=erase if adc_valid else 0,
        )
        ctl["status"]["bank_miss"] = self.bank_miss
        if adc_valid:
            samples = correct_word(adc, self.baseline, self.gain, self.params.asym_alpha)
        else:
            samples = [0] * LANES
        return ctl, samples
