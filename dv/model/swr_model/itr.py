import math
from collections import deque
from dataclasses import dataclass

import numpy as np

from .fixed import CTL, STATUS, floor_shift, sat, wrap

LANES = 8
PHASES = 64
TAPS = 6
ONE = 1 << 24                 # one sample in NCO units
FREQ_W = 24
D_W = 27
PREAMBLE_BITS = 192
TAIL_BITS = 32
BLOCK_A = (2, 5)              # sample words, end exclusive
BLOCK_B_EARLIEST = 13         # the first word whose weights are ready
BLOCK_B_LONGEST = 10
LOAD_FIRST_BIT = 153
LEVELS = (1, 1, -1, -1)
CORDIC_ANGLES = (32768, 19344, 10221, 5188, 2604, 1303, 652, 326, 163, 81)
BLOCK_GAINS = (53404, 44014, 37086, 31788, 27623, 25840, 24274, 22887, 21650, 20540, 19538, 18629, 17801,
               17044, 16348, 15707, 15114, 14565, 14054)    # KB, indexed by BL - 18
MIN_M2 = 1 << 13
RATIO_FIRST = 21              # SR >>> 21 of a ratio of 0.5
RATIO_LAST = 85
TRACK_HELD = 3                # lanes of the previous used word that the tracking terms read
LARGE_ERROR = 16              # returned errors from -16 to 15 are small
FOLD_SWAP = {0: lambda r, i: (r, i), 1: lambda r, i: (i, -r), 2: lambda r, i: (-r, -i), 3: lambda r, i: (-i, r)}


def rha(value):
    """Round half away from zero."""
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


# INTERPOLATION TABLE


def kaiser_sinc(x, beta=3.0, half=3.0):
    x = np.asarray(x, dtype=np.float64)
    inside = np.abs(x) < half
    window = np.i0(beta * np.sqrt(np.clip(1.0 - (x / half) ** 2, 0.0, 1.0))) / np.i0(beta)
    return np.where(inside, np.sinc(x) * window, 0.0)


def interp_table():
    """64 x 6 signed codes in 2^-10, every row summing to 1024."""
    table = np.zeros((PHASES, TAPS), dtype=np.int64)
    for phase in range(PHASES):
        mu = (phase + 0.5) / PHASES
        taps = kaiser_sinc(np.arange(TAPS) - 2 - mu)
        taps = taps / taps.sum()
        codes = np.array([rha(1024.0 * tap) for tap in taps], dtype=np.int64)
        codes[int(np.argmax(taps))] += 1024 - codes.sum()
        table[phase] = codes
    return table


TABLE = interp_table()


# ACQUISITION ARITHMETIC

RT7 = [rha(2**16 * 128 / (128 + i + 0.5)) for i in range(128)]
COS = [rha(127 * math.cos(2 * math.pi * p / 256)) for p in range(256)]
SIN = [rha(127 * math.sin(2 * math.pi * p / 256)) for p in range(256)]
RATIO_TABLE = [rha(2**17 / (6 * (k + RATIO_FIRST) + 3)) for k in range(RATIO_LAST - RATIO_FIRST + 1)]


def reference_frequency(tau30):
    """1 / (4 tau) in 2^-24 cycle per sample, by one Newton step from a 128-entry table."""
    tau16 = tau30 >> 14
    r0 = RT7[(tau30 >> 23) & 127]
    e = (tau16 * r0) >> 14
    return ((r0 * ((1 << 19) - e)) >> 17) << 5


def large_error(err):
    """A returned error outside -16 to 15, that is err >>> 4 neither 0 nor -1."""
    return not -LARGE_ERROR <= err < LARGE_ERROR


def reference_index(n, freq):
    return ((n * freq - (1 << 21) + (1 << 15)) % (1 << 24)) >> 16


@dataclass(frozen=True)
class BlockB:
    first: int
    last: int
    ratio_first: int
    ratio_last: int
    gain: int


def block_b_words(tau30):
    """Words of block B and of its amplitude ratio, and the gain K, from the bank's tau."""
    last = ((152 * (tau30 >> 14)) >> 19) - 1
    first = max(BLOCK_B_EARLIEST, last - BLOCK_B_LONGEST + 1)
    return BlockB(first, last, last - 5, last - 2, BLOCK_GAINS[last - 18])


def fold(real, imag):
    """Pattern alignment q and the folded vector."""
    if real >= abs(imag):
        q = 0
    elif imag >= abs(real):
        q = 1
    elif -real >= abs(imag):
        q = 2
    else:
        q = 3
    return q, FOLD_SWAP[q](real, imag)


def cordic(x0, y0, iterations=10):
    """Vectoring CORDIC angle in 2^-16 T."""
    x, y, theta = x0, y0, 0
    for i in range(iterations):
        s = 1 if y >= 0 else -1
        x, y = x + s * (y >> i), y - s * (x >> i)
        theta += s * CORDIC_ANGLES[i]
    return theta


def block_a_result(real, imag, tau30):
    """Alignment, phase and the scaled components of block A for the block-B weights."""
    q, (x0, y0) = fold(real, imag)
    theta = cordic(x0, y0)
    ra, ia = real >> 7, imag >> 7
    m2 = ra * ra + ia * ia
    result = {"q": q, "theta": theta, "ra": ra, "ia": ia, "m2": m2, "block_a": (real, imag)}
    if m2 < MIN_M2:
        return result

    # reciprocal of |A|^2 from its leading one and five bits below it
    lead = m2.bit_length() - 1
    index = (m2 >> (lead - 5)) & 31
    reciprocal = rha(2**21 / (32 + index + 0.5))
    tau16 = tau30 >> 14
    tt = (tau16 * tau16) >> 16
    te = 160 * tt - ((55 * tau16) >> 1)
    gain = block_b_words(tau30).gain
    gain_f = (tt * gain) >> 20
    gain_s = (te * gain) >> 26

    def scaled(component, gain):
        return (((component * gain) >> 4) * reciprocal) >> 12

    result.update(lead=lead, reciprocal=reciprocal, gain_f=gain_f, gain_s=gain_s,
                  real_f=scaled(ra, gain_f), imag_f=scaled(ia, gain_f), real_s=scaled(ra, gain_s),
                  imag_s=scaled(ia, gain_s), real_r=(ra * reciprocal) >> 4, imag_r=(ia * reciprocal) >> 4,
                  tht=(theta * tau16) >> 8)
    return result


def block_b_weights(result, p):
    """Frequency, step and amplitude-ratio weights of one block-B sample with table index p."""
    lead = result["lead"]
    weight_f = (-(SIN[p] * result["real_f"] + COS[p] * result["imag_f"])) >> (lead - 3)
    weight_s = (-(SIN[p] * result["real_s"] + COS[p] * result["imag_s"])) >> (lead - 3)
    weight_r = (COS[p] * result["real_r"] - SIN[p] * result["imag_r"]) >> (lead - 7)
    return weight_f, weight_s, weight_r


def ratio_reciprocal(sum_r):
    """2^9 over the amplitude ratio of block B to block A, clipped to ratios of 0.5 to 2."""
    index = min(max(sum_r >> 21, RATIO_FIRST), RATIO_LAST)
    return RATIO_TABLE[index - RATIO_FIRST]


def feed_forward_load(result, sum_f, sum_s, sum_r):
    """Frequency and phase step that the load writes before saturation."""
    reciprocal = ratio_reciprocal(sum_r)
    return {"nr": reciprocal, "fest": (-reciprocal * sum_f) >> 5,
            "step": ((-reciprocal * sum_s) >> 5) - result["tht"]}


# FREQUENCY REFINEMENT

REFINE_FIRST_WORD = 2
REFINE_MIN_M = 1 << 14
REFINE_LANDING = 13           # cycles from word U's input cycle to the landing edge
REFINE_BIT = 168              # the D term counts the drift from this bit on
RECIPROCAL = [rha(2**21 / (32 + i + 0.5)) for i in range(32)]
MOMENT_GAIN = {n: rha(2**16 * 6 * 1024 / (4 * math.pi * (n * n - 1))) for n in range(21, 44)}


def fsat(value, tau30):
    return min(max(value, -(1 << 23), (1 << 30) - tau30), (1 << 23) - 1)


def refinement_last_word(tau30):
    """Word U, the last sample word of the window."""
    return ((184 * (tau30 >> 14)) >> 19) - 1


def word_correlation(samples, word, reference):
    """cr and ci of one sample word against the reference of block A."""
    real = imag = 0
    for lane, x in enumerate(samples):
        p = reference_index(8 * word + lane, reference)
        real += x * COS[p]
        imag -= x * SIN[p]
    return real, imag


def refinement_estimate(total, moment, words, tau30):
    """f2 from the window sum S, the first moment C and the window length N.

    ``estimate`` is f2 before fsat, and ``ok`` is clear when m is below 2^14.
    """
    m = max(abs(total[0]), abs(total[1]))
    result = {"m": m, "ok": m >= REFINE_MIN_M}
    if not result["ok"]:
        return result
    r = max(m.bit_length() - 1 - 15, 0)
    s = [part >> r for part in total]
    c = [sat(part >> r, 20) for part in moment]
    q = c[1] * s[0] - c[0] * s[1]
    magnitude = s[0] * s[0] + s[1] * s[1]
    lead = magnitude.bit_length() - 1
    reciprocal = RECIPROCAL[(magnitude >> (lead - 5)) & 31]
    p = sat((q * reciprocal) >> (lead - 4), 26)
    tau16 = tau30 >> 14
    tt = (tau16 * tau16) >> 16
    estimate = -((((p * MOMENT_GAIN[words]) >> 16) * tt) >> 16)
    result.update(r=r, s=s, c=c, q=q, magnitude=magnitude, reciprocal=reciprocal, p=p, estimate=estimate,
                  f2=fsat(estimate, tau30))
    return result


# UNIT MODEL


@dataclass
class ItrParams:
    tau30: int = 1 << 30
    acq_kp_shift: int = 0
    acq_ki_shift: int = 0
    trk_kp_shift: int = 0
    trk_ki_shift: int = 0
    sync_pattern: int = 0
    sync_len: int = 16
    sync_max_err: int = 0
    sync_window: int = 64
    sync_target: tuple = (0, 0)
    data_bits: int = 128

    @classmethod
    def from_bank(cls, bank):
        itr = bank["itr"]
        return cls(
            tau30=itr["tau"],
            acq_kp_shift=itr["acq_kp_shift"],
            acq_ki_shift=itr["acq_ki_shift"],
            trk_kp_shift=itr["trk_kp_shift"],
            trk_ki_shift=itr["trk_ki_shift"],
            sync_pattern=itr["sync_pattern"],
            sync_len=itr["sync_len"],
            sync_max_err=itr["sync_max_err"],
            sync_window=itr["sync_window"],
            sync_target=tuple(wrap(int(g), 10) for g in bank["eq"]["tgt"]),
            data_bits=8 * bank["det"]["data_words"],
        )


def sync_thresholds(pattern, g1, g2):
    """Slicer threshold of each mark bit, in time order, fed back from the mark's own earlier bits.

    Bits before the mark are 0, the end of the preamble.
    """
    earlier = [0, 0] + [int(bit) for bit in pattern]
    return [g1 * (2 * earlier[i + 1] - 1) + g2 * (2 * earlier[i] - 1) for i in range(len(pattern))]


@dataclass
class Instant:
    bit: int          # sector bit index
    acq_bit: int      # bit index since the last zero-phase start
    word: int         # sample word since the last zero-phase start that holds sample 0 of W-1
    base: int
    phase: int
    position: int     # NCO position relative to sample 0 of W-1
    z: int
    erase: int
    decision: int     # cycle


def effective_position(instant):
    """Interpolated position of an instant, in samples from the first sample word after its zero-phase start."""
    return 8 * instant.word + (instant.position >> 24) + (((instant.position >> 18) & 63) + 0.5) / PHASES


class Itr:
    """Cycle model of timing recovery.

    ``run`` takes the words on ``fe_itr_word`` as (cycle, ctl dict, samples) and the
    words on ``eq_loop_fb`` as (cycle, unpacked swr_fb_word_t). It returns the
    words on ``itr_eq_word`` as dicts with cycle, ctl, samples and the sector bit
    index of each lane.
    """

    def __init__(self, banks):
        self.banks = banks
        self.params = ItrParams()
        self.reference = reference_frequency(self.params.tau30)
        self.block_b_plan = block_b_words(self.params.tau30)
        self.sector = None
        self.open = False
        self.closed = False
        self.freq = 0
        self.sync_events = []
        self.snapshots = []
        self.instants = []
        self.acq = []
        self.updates = []
        self.due_counts = []
        self.dropped = []
        self.decided_bits = 0
        self.edge_d, self.edge_freq = {}, {}
        self.track_held = ([0] * TRACK_HELD, [0] * TRACK_HELD)
        self.refinement = None
        self.refinements = []
        self._zero_phase()

    # SECTOR STATE

    def _zero_phase(self):
        tau_n = self.params.tau30 >> 6
        self.P, self.D, self.freq, self.tau_n = 0, 0, 0, tau_n
        self.J = [j * tau_n for j in range(9)]
        self.history = [[0] * LANES for _ in range(3)]
        self.flags = [0, 0, 0]
        self.sample_words = 0
        self.acq_bits = 0
        self.block_a = [0, 0]
        self.block_b = [0, 0, 0]
        self.coefficients = None
        self.q = 0
        self.ff = None
        self.blocks_erased = False
        self.load_cycle = None
        self.load_first_bit = None
        self.loaded_freq = None
        self.z_by_acq_bit = {}
        self.window = [0, 0]
        self.window_running = [0, 0]
        self.window_erased = False
        if self.refinement and self.refinement["state"] == "in flight":
            self.refinement["state"] = "dropped"
        self.refinement = None

        # loop updates still in flight never reach the new epoch
        self.dropped.extend(sorted(set(self.edge_d) | set(self.edge_freq)))
        self.edge_d, self.edge_freq = {}, {}
        self.decided = False
        self.pb = self.decided_bits + PREAMBLE_BITS

    def _open(self, ctl):
        # the older sector's snapshot takes the frequency its loop held when this sos came
        if self.sector is not None and "held_freq" not in self.sector:
            self.sector["held_freq"] = self.freq_of_cycle
        self.open, self.closed = True, False
        status = STATUS.zero()
        status["bank_miss"] = ctl["status"]["bank_miss"]
        if ctl["bank_load"]:
            self.params = ItrParams.from_bank(self.banks[ctl["bank"]])
            self.reference = reference_frequency(self.params.tau30)
            self.block_b_plan = block_b_words(self.params.tau30)

        # a flush of the previous sector can still be in the decision pipeline
        self.sector = {"bank": ctl["bank"], "seq": ctl["seq"], "snap_en": ctl["snap_en"], "status": status,
                       "sync_cycle": None, "sync_bit": None, "data_bits": self.params.data_bits, "packer": [],
                       "done": False}
        self.decided_bits = 0
        self.suspended = False
        self.returned_samples = {}
        self.returned_erased = {}
        self.returned_words = 0
        self.search_done = False
        self._zero_phase()

    # CYCLE LOOP

    def run(self, words, returned=()):
        inputs = {}
        for cycle, ctl, samples in words:
            inputs.setdefault(cycle, []).append((ctl, list(samples)))
        feedback = {}
        for cycle, word in returned:
            feedback.setdefault(cycle, []).append(word)
        cycles = list(inputs) + list(feedback)
        self.output = []
        self.queue = deque()
        self.pending_decision = None
        self.packer_in = {}
        self.later = {}
        self.edge_d, self.edge_freq = {}, {}
        for cycle in range(min(cycles + [0]), max(cycles + [0]) + 40):
            self._cycle(cycle, inputs.get(cycle, []), feedback.get(cycle, []))
        return self.output

    def _cycle(self, cycle, words, returned):
        self.decided = False
        self.freq_of_cycle = self.freq
        decision, self.pending_decision = self.pending_decision, None
        if decision and decision[0] == cycle:
            self._decide(cycle, flush=decision[1])
        elif decision:
            self.pending_decision = decision

        # a returned word sees the sector state of its cycle, before an input word closes it
        for word in returned:
            self._returned(cycle, word)
        for ctl, samples in words:
            self._input(cycle, ctl, samples)
        if cycle in self.packer_in:
            self._pack(cycle, *self.packer_in.pop(cycle))
        for action in self.later.pop(cycle, []):
            action()

        # one word a cycle to the port, never in the cycle it was queued
        if self.queue and self.queue[0]["placed"] < cycle:
            self._port(cycle, self.queue.popleft())
        self._edge(cycle)

    def _enqueue(self, cycle, word, sector):
        word["placed"] = cycle
        word["sector"] = sector
        word["status"] = dict(sector["status"])
        self.queue.append(word)

    def _at(self, cycle, action):
        self.later.setdefault(cycle, []).append(action)

    def _port(self, cycle, word):
        sector = word.pop("sector")
        ctl = word["ctl"]
        ctl["status"] = word.pop("status")
        if not ctl["empty"]:
            ctl["preamble"] = int(sector["sync_cycle"] is None or cycle <= sector["sync_cycle"])
        word["cycle"] = cycle
        self.output.append(word)
        if ctl["close"] and ctl["snap_en"]:
            freq = sector.get("held_freq", self.freq_of_cycle)
            self.snapshots.append({"cycle": cycle + 1, "seq": ctl["seq"], "bank": ctl["bank"], "freq": freq})

    def _ctl(self, sector, empty, **fields):
        ctl = CTL.zero()
        ctl.update(valid=1, empty=empty, bank=sector["bank"], seq=sector["seq"], snap_en=sector["snap_en"])
        ctl.update(fields)
        return ctl

    # INPUT WORDS

    def _input(self, cycle, ctl, samples):
        if not ctl["valid"]:
            return
        if ctl["sos"]:
            self._open(ctl)
            sector = self.sector
            sos_word = {"ctl": self._ctl(sector, 1, sos=1, bank_load=ctl["bank_load"]), "samples": [0] * LANES,
                        "bits": []}
            self._at(cycle + 6, lambda: self._enqueue(cycle + 6, sos_word, sector))
        if not self.open or self.closed:
            return
        if ctl["abort"]:
            self._flush(cycle, "abort_rg")
        elif ctl["servo"]:
            if self.sector["sync_bit"] is not None:
                self._flush(cycle, "abort_sg")
            else:
                self.suspended = True
                self.pending_decision = None
        elif not ctl["empty"]:
            if self.suspended:
                self.suspended = False
                self._zero_phase()
            self.history = self.history[1:] + [list(samples)]
            self.flags = self.flags[1:] + [ctl["erase"]]
            self._measure(cycle, self.sample_words, samples, ctl["erase"])
            self.sample_words += 1
            if self.sample_words >= 2:
                self.pending_decision = (cycle + 1, None)

    def _flush(self, cycle, reason):
        self.closed = True
        self.pending_decision = (cycle + 1, reason)

    # DECISIONS

    def _sample(self, index):
        word, lane = divmod(index + 8, LANES)
        return self.history[word][lane]

    def _flag(self, index):
        word, lane = divmod(index + 8, LANES)
        return (self.flags[word] >> lane) & 1

    def _decide(self, cycle, flush=None):
        if flush is not None:
            if self.sample_words < 1:
                self.packer_in[cycle + 5] = ([], flush, self.sector)
                return
            self.history = self.history[1:] + [[0] * LANES]
            self.flags = self.flags[1:] + [0]
            word_index = self.sample_words - 1
        else:
            word_index = self.sample_words - 2
        positions = [self.P + self.D + self.J[j] for j in range(9)]
        due = sum(1 for t in positions if t < 8 * ONE)
        self.due_counts.append((cycle, due))
        count = min(due, 8)
        bits = []
        for j in range(count):
            t = positions[j]
            base, phase = t >> 24, (t >> 18) & 63
            acc = sum(int(TABLE[phase][i]) * self._sample(base - 2 + i) for i in range(TAPS))
            instant = Instant(self.decided_bits + j, self.acq_bits + j, word_index, base, phase, t,
                              sat((acc + 512) >> 10, 8), self._flag(base) | self._flag(base + 1), cycle)
            bits.append(instant)
        self.instants.extend(bits)
        self.decided_bits += count
        self._acquire(cycle, bits)
        self.acq_bits += count
        self.new_P = positions[count] - 8 * ONE
        self.decided = True
        if self.new_P < -ONE and flush is None:
            self.closed = True
            flush = "itr_overrun"
        self.packer_in[cycle + 5] = (bits, flush, self.sector)

    # PACKER

    def _pack(self, cycle, bits, flush, sector):
        if sector["done"]:
            return
        packer = sector["packer"]
        packer.extend(bits)
        tail = None if sector["sync_bit"] is None else sector["sync_bit"] + sector["data_bits"] + TAIL_BITS - 1
        formed, closing = [], False
        while len(packer) >= LANES:
            group, packer = packer[:LANES], packer[LANES:]
            formed.append(group)
            if tail is not None and group[0].bit <= tail <= group[-1].bit:
                closing = True
                break

        # a flush that forms the word with the last tail bit is a normal close
        if not closing and flush:
            if packer:
                formed.append(packer)
                if tail is not None and any(instant.bit == tail for instant in packer):
                    flush = None
            closing = True
        else:
            flush = None
        if closing:
            packer = []
            sector["done"] = True
            if sector is self.sector:
                self.closed = True
        sector["packer"] = packer
        for index, group in enumerate(formed):
            last = closing and index == len(formed) - 1
            if last and flush:
                sector["status"][flush] = 1
            self._enqueue(cycle, self._sample_word(sector, group, close=last), sector)
        if closing and not formed:
            if flush:
                sector["status"][flush] = 1
            self._enqueue(cycle, {"ctl": self._ctl(sector, 1, close=1), "samples": [0] * LANES, "bits": []}, sector)

    def _sample_word(self, sector, group, close=False):
        samples = [instant.z for instant in group] + [0] * (LANES - len(group))
        erase = sum(instant.erase << lane for lane, instant in enumerate(group))
        data_end = None if sector["sync_bit"] is None else sector["sync_bit"] + sector["data_bits"] - 1
        dend = any(instant.bit == data_end for instant in group)
        ctl = self._ctl(sector, 0, close=int(close), dend=int(dend), lane=(data_end & 7) if dend else 0, erase=erase)
        return {"ctl": ctl, "samples": samples, "bits": [instant.bit for instant in group]}

    # ACQUISITION AND PREAMBLE LOOP

    def _measure(self, cycle, word, samples, erase=0):
        plan = self.block_b_plan
        if erase and (BLOCK_A[0] <= word < BLOCK_A[1] or plan.first <= word <= plan.last):
            self.blocks_erased = True
        if BLOCK_A[0] <= word < BLOCK_A[1]:
            for lane, x in enumerate(samples):
                p = reference_index(8 * word + lane, self.reference)
                self.block_a[0] += x * COS[p]
                self.block_a[1] -= x * SIN[p]
            if word == BLOCK_A[1] - 1:
                self.coefficients = block_a_result(*self.block_a, self.params.tau30)
                self.q = self.coefficients["q"]
        elif plan.first <= word <= plan.last:
            if "lead" in self.coefficients:
                word_f = word_s = 0
                for lane, x in enumerate(samples):
                    p = reference_index(8 * word + lane, self.reference)
                    weight_f, weight_s, weight_r = block_b_weights(self.coefficients, p)
                    word_f += x * weight_f
                    word_s += x * weight_s
                    if plan.ratio_first <= word <= plan.ratio_last:
                        self.block_b[2] += x * weight_r

                # each word's share of SF and SS is floored by 2^4
                self.block_b[0] += word_f >> 4
                self.block_b[1] += word_s >> 4

            # the last word's sum and its product with NR join the load three cycles after it enters
            if word == plan.last:
                self.ff = dict(self.coefficients, block_b=plan, last_cycle=cycle, ready=cycle + 3)
                if "lead" in self.coefficients:
                    self.ff.update(sf=self.block_b[0], ss=self.block_b[1], sr=self.block_b[2])
                    self.ff.update(feed_forward_load(self.coefficients, *self.block_b))
                self.acq.append(self.ff)

        last = refinement_last_word(self.params.tau30)
        if REFINE_FIRST_WORD <= word <= last:
            self.window_erased |= bool(erase)
            part = word_correlation(samples, word, self.reference)
            self.window = [total + value for total, value in zip(self.window, part)]
            self.window_running = [running + total for running, total in zip(self.window_running, self.window)]
            if word == last:
                self._refine(cycle, last)

    def _refine(self, cycle, last):
        words = last - REFINE_FIRST_WORD + 1
        moment = [wrap((words + 1) * total - 2 * running, 28)
                  for total, running in zip(self.window, self.window_running)]
        estimate = refinement_estimate(self.window, moment, words, self.params.tau30)
        state = "in flight" if estimate["ok"] and not self.window_erased else "skipped"
        self.refinement = dict(estimate, word_cycle=cycle, edge=cycle + REFINE_LANDING, words=words,
                               total=list(self.window), running=list(self.window_running), moment=moment,
                               erased=self.window_erased, seq=self.sector["seq"], state=state)
        self.refinements.append(self.refinement)

    def _acquire(self, cycle, bits):
        for instant in bits:
            self.z_by_acq_bit[instant.acq_bit] = instant.z

        # Mueller-Muller on the own samples of decisions from bit 153 on, to preamble bit 191
        if not bits or bits[0].acq_bit < LOAD_FIRST_BIT:
            return
        if any(instant.erase for instant in bits):
            return
        total, active = 0, False
        for instant in bits:
            k = instant.acq_bit
            if k < PREAMBLE_BITS:
                active = True
                now, before = LEVELS[(k + self.q) % 4], LEVELS[(k - 1 + self.q) % 4]
                total += self.z_by_acq_bit.get(k - 1, 0) * now - instant.z * before
        if active:
            self._loop_update(cycle + 7, total, self.params.acq_kp_shift, self.params.acq_ki_shift)

    def _loop_update(self, edge, error, kp_shift, ki_shift, gain_p=14, gain_i=16, source="preamble"):
        if kp_shift:
            self.edge_d[edge] = self.edge_d.get(edge, 0) - floor_shift(error << gain_p, kp_shift)
        if ki_shift:
            self.edge_freq.setdefault(edge, []).append(-floor_shift(error << gain_i, ki_shift))
        self.updates.append({"edge": edge, "error": error, "seq": self.sector["seq"], "source": source})

    def _fsat(self, value):
        return fsat(value, self.params.tau30)

    def _land_refinement(self, cycle):
        """D and freq terms of the refinement at its landing edge, or None."""
        refinement = self.refinement
        if not refinement or refinement["state"] != "in flight":
            return None
        if cycle == refinement["edge"] - 1:
            refinement["first_bit"] = self.acq_bits
        if cycle != refinement["edge"]:
            return None
        if self.loaded_freq is None:
            refinement["state"] = "skipped"
            return None
        delta = refinement["f2"] - self.loaded_freq
        step = sat((delta * max(refinement["first_bit"] - REFINE_BIT, 0)) >> 6, D_W)
        refinement.update(f1=self.loaded_freq, delta=delta, step=step, state="landed")
        return step, delta

    def _edge(self, cycle):
        load = None
        if self.open and self.load_cycle is None and self.acq_bits >= LOAD_FIRST_BIT:
            assert self.ff is not None and cycle >= self.ff["ready"], f"block B not ready for the load at cycle {cycle}"
            self.load_cycle = cycle
            self.load_first_bit = self.acq_bits
            if self.params.acq_kp_shift and "fest" in self.ff and not self.blocks_erased:
                load = self.ff

        correction = self.edge_d.pop(cycle, 0)
        deltas = self.edge_freq.pop(cycle, [])
        refined = self._land_refinement(cycle)
        if refined:
            correction += refined[0]
            deltas.append(refined[1])
        freq_held = self.freq
        if self.decided:
            tau_held = self.tau_n
            self.P = self.new_P
            self.tau_n = floor_shift(self.params.tau30 + freq_held, 6)
            self.J = [j * tau_held for j in range(9)]

        # the feed-forward load replaces the loop updates at its edge
        if load:
            self.D = sat(load["step"], D_W)
            self.freq = self._fsat(load["fest"])
            self.loaded_freq = self.freq
            return
        self.D = sat((0 if self.decided else self.D) + correction, D_W)
        if deltas:
            self.freq = self._fsat(self.freq + sum(deltas))

    # RETURNED WORDS

    def _returned(self, cycle, word):
        ctl = word["ctl"]
        if not (self.open and not self.closed and ctl["valid"] and ctl["seq"] == self.sector["seq"]):
            return
        if ctl["empty"]:
            return
        first = 8 * self.returned_words
        self.returned_words += 1
        for lane in range(LANES):
            self.returned_samples[first + lane] = wrap(int(word["y"][lane]), 8)
            self.returned_erased[first + lane] = (ctl["erase"] >> lane) & 1
        self._search(cycle, first)
        if not ctl["erase"]:
            self._track(cycle, first, word)

    def _search(self, cycle, first):
        if self.search_done:
            return
        params = self.params
        pattern = [(params.sync_pattern >> (params.sync_len - 1 - i)) & 1 for i in range(params.sync_len)]
        thresholds = sync_thresholds(pattern, *params.sync_target)
        end = self.pb + params.sync_window - 1
        for k in range(first, first + LANES):
            if k < self.pb or k > end:
                continue
            if k >= self.pb + params.sync_len - 1:
                first_bit = k - params.sync_len + 1
                window = [self.returned_samples.get(first_bit + i) for i in range(params.sync_len)]
                erased = [self.returned_erased.get(first_bit + i, 0) for i in range(params.sync_len)]
                if None not in window:
                    window = [int(16 * y >= t) for y, t in zip(window, thresholds)]
                misses = sum(a != b or e for a, b, e in zip(window, pattern, erased))
                if None not in window and misses <= params.sync_max_err:
                    self.search_done = True
                    self._at(cycle + 3, lambda k0=k + 1, sector=self.sector: self._sync(cycle + 3, k0, sector))
                    return
            if k == end:
                self.search_done = True
                self._at(cycle + 3, lambda sector=self.sector: self._no_sync(cycle + 3, sector))
                return

    # A decision stands for a word that counted, even if the sector has closed at the
    # input since or the next sector has started. Only a close already in the packer
    # takes it away from the sector.

    def _sync(self, cycle, k0, sector):
        self.sync_events.append({"cycle": cycle, "seq": sector["seq"], "word": k0 >> 3, "lane": k0 & 7})
        if sector["done"]:
            return
        sector["sync_bit"] = k0
        sector["sync_cycle"] = cycle

    def _no_sync(self, cycle, sector):
        if sector["done"]:
            return
        sector["status"]["no_sync"] = 1
        sector["done"] = True
        if sector is self.sector:
            self.closed = True
        sector["packer"] = []
        self.packer_in = {when: entry for when, entry in self.packer_in.items() if entry[2] is not sector}
        self._enqueue(cycle, {"ctl": self._ctl(sector, 1, close=1), "samples": [0] * LANES, "bits": []}, sector)

    def _track(self, cycle, first, word):
        # lanes 5 to 7 of the previous used word, then this word's lanes
        errors = self.track_held[0] + [sat(e, 9) for e in word["err"]]
        samples = self.track_held[1] + [sat(y, 8) for y in word["y"]]
        self.track_held = (errors[-TRACK_HELD:], samples[-TRACK_HELD:])
        total, active = 0, False
        for lane in range(-1, LANES - 1):
            i = TRACK_HELD + lane
            if first + lane >= self.pb + 1:
                active = True
                if not any(large_error(e) for e in errors[i - 2:i + 2]):
                    total += errors[i - 1] * samples[i] - errors[i] * samples[i - 1]
        if active:
            self._loop_update(cycle + 4, total, self.params.trk_kp_shift, self.params.trk_ki_shift, source="returned")
