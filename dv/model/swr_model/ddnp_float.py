from dataclasses import dataclass, field, replace

import numpy as np

from . import channel, ddnp, flt, sova_float

PATTERNS = 32
CLASSES = 8
WINDOW_BITS = sova_float.WINDOW_BITS
WORDS_PER_WINDOW = WINDOW_BITS // 8
GROUP_WINDOWS = 8          # windows that share one table
IVAR_MEDIAN = ddnp.IVAR_MEDIAN / 2.0**15

# Mean and tap steps are one LSB of the entry fields. The inverse variance steps in
# 1/64, the LSB of the adapted value with its fraction, over the range of ivar 1..255.
MEAN_STEP, MEAN_RANGE = 1.0 / 64, (-2.0, 127.0 / 64)
TAP_STEP, TAP_RANGE = 1.0 / 128, (-1.0, 127.0 / 128)
IVAR_STEP, IVAR_RANGE = 1.0 / 64, (8.0 / 64, 2047.0 / 64)
IVAR_LOAD_FRACTION = 4.0 / 64      # a load puts the fraction at half an ivar LSB
EST_RANGE = (-0.5, 127.0 / 256)
LOG_VARIANCE_OFFSET = np.log(32.0)   # lvar is ln(256 / ivar code) metric units


# SETTINGS


@dataclass
class Control:
    mean_en: bool = True
    pred_en: bool = True
    var_en: bool = True
    mean_shift: int = 0
    var_shift: int = 0
    lts_en: bool = True
    lts_shift: int = 11
    llr_shift: int = 4       # only for quantize()


# shipped configuration: only the inverse variances adapt, with the LTS loop running
SHIPPED = Control(mean_en=False, pred_en=False)


@dataclass
class Entries:
    """Adapted part of the table: residual means, predictor taps and inverse variances."""

    residual: np.ndarray = field(default_factory=lambda: np.zeros((3, PATTERNS)))
    taps: np.ndarray = field(default_factory=lambda: np.zeros((2, PATTERNS)))
    ivar: np.ndarray = field(default_factory=lambda: np.ones(PATTERNS))

    def copy(self):
        return Entries(self.residual.copy(), self.taps.copy(), self.ivar.copy())

    @classmethod
    def from_codes(cls, entries):
        """Entries as a load leaves them, from entry dicts in the bank's integer codes."""
        residual = np.array([[entry[f"m{j}"] / 64.0 for entry in entries] for j in range(3)])
        taps = np.array([[entry[f"w{i}"] / 128.0 for entry in entries] for i in (1, 2)])
        ivar = np.array([entry["ivar"] / 8.0 + IVAR_LOAD_FRACTION for entry in entries])
        return cls(residual, taps, ivar)


# TABLE


def shift_parts(est):
    """Signed transition shifts E[q] of every pattern's transitions, in T, [4, 32]."""
    parts = np.zeros((4, PATTERNS))
    for pattern in range(PATTERNS):
        for q in range(4):
            newer, older = (pattern >> q) & 1, (pattern >> (q + 1)) & 1
            if newer == older:
                continue
            weights = ddnp.run_weights(pattern, q)
            polarity = 1 - newer
            value = sum(w / 8.0 * est[4 * polarity + r] for r, w in enumerate(weights))
            parts[q, pattern] = value if newer else -value
    return parts


def effective_means(target, est, residual):
    """Means of y[k], y[k-1], y[k-2] for every pattern, [3, 32]."""
    pattern = np.arange(PATTERNS)
    symbol = np.array([2.0 * ((pattern >> q) & 1) - 1.0 for q in range(5)])
    shift = np.vstack([shift_parts(est), np.zeros(PATTERNS)])
    level = np.array([symbol[q] - shift[q] - (shift[q - 1] if q else 0.0) for q in range(5)])
    g1, g2 = target[1], target[2]
    ideal = np.array([level[j] + g1 * level[j + 1] + g2 * level[j + 2] for j in range(3)])
    return ideal + residual


def neutral_entries():
    """A bank of neutral entries (zero means and taps, ivar 1.0) as loaded."""
    return Entries.from_codes([ddnp.default_entry() for _ in range(PATTERNS)])


def metric_table(target, est, entries):
    means = effective_means(target, est, entries.residual)
    return sova_float.DdnpTable(means, entries.taps, entries.ivar, LOG_VARIANCE_OFFSET - np.log(entries.ivar))


# ADAPTATION


def _sign(value):
    return (value > 0) - (value < 0)


def pattern_of(bits, k):
    return int(bits[k]) | int(bits[k - 1]) << 1 | int(bits[k - 2]) << 2 | int(bits[k - 3]) << 3 \
        | int(bits[k - 4]) << 4


def whitened(entries, means, bits, y, k):
    """Pattern, noise n[j] of y[k-j] and whitened error of bit k."""
    pattern = pattern_of(bits, k)
    noise = [float(y[k - j] - means[j, pattern]) for j in range(3)]
    error = noise[0] - entries.taps[0, pattern] * noise[1] - entries.taps[1, pattern] * noise[2]
    return pattern, noise, float(error)


def adapt_word(entries, means, bits, y, usable, word, control, lfsr, every_bit=True):
    """Steps of one data word in floating point, by the sign rules of the unit.

    Means and predictors step on lane word mod 8 under the mean gate. Every usable
    bit of the word votes on the inverse variance of its own pattern, and the votes
    of a pattern are summed and added under the variance gate, so every input is
    read before any step of the word lands. bits, y and usable are indexed by data
    bit, and means are the effective means in force.
    """
    mean_gate = lfsr.low_zero(control.mean_shift)
    var_gate = lfsr.low_zero(control.var_shift, 16)
    mean_bit = 8 * word + word % 8
    votes = np.zeros(PATTERNS)
    residual_step = np.zeros((3, PATTERNS))
    tap_step = np.zeros((2, PATTERNS))
    for k in range(8 * word, 8 * word + 8) if every_bit else (mean_bit,):
        if not usable(k):
            continue
        pattern, noise, error = whitened(entries, means, bits, y, k)
        energy = error * error * entries.ivar[pattern]
        votes[pattern] += int(energy < IVAR_MEDIAN) - int(energy > IVAR_MEDIAN)
        if k == mean_bit and mean_gate:
            for j in range(3):
                residual_step[j, pattern] = MEAN_STEP * _sign(noise[j])
            for i in range(2):
                tap_step[i, pattern] = TAP_STEP * _sign(error) * _sign(noise[i + 1])

    if control.mean_en:
        entries.residual[:] = np.clip(entries.residual + residual_step, *MEAN_RANGE)
    if control.pred_en:
        entries.taps[:] = np.clip(entries.taps + tap_step, *TAP_RANGE)
    if control.var_en and var_gate:
        entries.ivar[:] = np.clip(entries.ivar + IVAR_STEP * votes, *IVAR_RANGE)


# TRANSITION-SHIFT LOOP


def transitions(bits, first, stop):
    """Class and sign of the transition into bits first to stop-1, class -1 where the bit repeats.

    The run is counted over the four bits before the transition, so first must be 4 or more.
    """
    b = np.asarray(bits, np.int64)
    i = np.arange(first, stop)
    changed = b[i] != b[i - 1]
    same1 = b[i - 2] == b[i - 1]
    same2 = same1 & (b[i - 3] == b[i - 1])
    same3 = same2 & (b[i - 4] == b[i - 1])
    run = 1 + same1.astype(int) + same2 + same3
    klass = np.where(changed, 4 * (1 - b[i]) + run - 1, -1)
    sign = np.where(changed, 2.0 * b[i] - 1.0, 0.0)
    return klass, sign


def lts_window(est, bits, y, reliable, first, stop, target, shift):
    """Estimates after one window whose gradient holds the transitions into bits first to stop-1.

    A transition is used when bits i-1 to i+2 are reliable (nonzero LLR). The
    expected samples carry the shifts of the estimates in force.
    """
    low, high = first - 3, stop + 3
    klass, sign = transitions(bits, low, high + 1)
    shifts = np.where(klass >= 0, sign * est[np.maximum(klass, 0)], 0.0)
    level = 2.0 * np.asarray(bits[low:high], float) - 1.0 - shifts[:-1] - shifts[1:]
    expected = level.copy()
    expected[1:] += target[1] * level[:-1]
    expected[2:] += target[2] * level[:-2]
    error = y[low:high] - expected

    g1, g2 = target[1], target[2]
    n = np.arange(first, stop) - low
    kernel = error[n - 1] + (1 + g1) * error[n] + (g1 + g2) * error[n + 1] + g2 * error[n + 2]
    used = (klass[n] >= 0) & reliable[n + low - 1] & reliable[n + low] & reliable[n + low + 1] \
        & reliable[n + low + 2]
    gradient = np.zeros(CLASSES)
    np.add.at(gradient, klass[n][used], -sign[n][used] * kernel[used])
    step = gradient * 2.0**-shift
    return np.clip(est + step - 0.5 * (step[1] + step[5]), *EST_RANGE)


# READER


@dataclass
class SectorRead:
    hard: np.ndarray
    soft: np.ndarray         # signed reliabilities in metric units, positive for 1
    errors: int
    slips: int
    samples: np.ndarray = None
    est: np.ndarray = None


class DdnpReader:
    """Floating-point chain with a DDNP SOVA whose table adapts from its own decisions.

    The table, the LTS estimates and the adaptation gates carry from sector to
    sector, as in one bank. A group of GROUP_WINDOWS windows is detected with
    the table as it stood after adapting on every group but the one just before
    it, which stands in for the decisions still inside the detector.
    """

    def __init__(self, flt_config, control=None, entries=None, est=None, lfsr_state=1, every_bit=True):
        self.flt_config = flt_config
        self.control = control or Control()
        self.entries = entries.copy() if entries is not None else neutral_entries()
        self.est = np.zeros(CLASSES) if est is None else np.array(est, float)
        self.lfsr = ddnp.Lfsr(lfsr_state)
        self.every_bit = every_bit   # False: variance votes on the mean lane only, for studies

    def snapshot(self):
        return self.entries.copy(), self.est.copy()

    def load(self, snapshot):
        entries, est = snapshot
        self.entries, self.est = entries.copy(), est.copy()

    def front_end(self, readback):
        config = replace(self.flt_config, lts_est=tuple(self.est), lts_en=False)
        return flt.FloatChain(config).run(readback)

    def read(self, readback, result=None):
        result = result if result is not None else self.front_end(readback)
        samples, slips = flt.data_samples(result, readback)
        start = flt.start_state(readback.bits[: readback.data.start])
        hard, soft = self.detect(samples, readback.data.stop - readback.data.start, start, result.target)
        errors = int(np.count_nonzero(hard != readback.data_bits))
        return SectorRead(hard, soft, errors, slips, samples, self.est.copy())

    def detect(self, samples, data_bits, start_state, target):
        """Windowed SOVA of one sector with adaptation and the LTS loop between groups."""
        control = self.control
        total = data_bits + sova_float.TAIL_BITS
        padded = np.zeros(total + 2)
        padded[: min(len(samples), total + 2)] = samples[: total + 2]
        blank = np.zeros(total, bool)
        blank[max(len(samples) - 2, 0):] = True
        blank |= padded[2:] == 0.0
        y = padded[2:]

        plan = sova_float.window_plan(data_bits)
        groups = [plan[i:i + GROUP_WINDOWS] for i in range(0, len(plan), GROUP_WINDOWS)]
        bm2 = np.zeros((len(plan) * WINDOW_BITS + sova_float.TAIL_BITS, PATTERNS))
        hard = np.zeros(data_bits, np.uint8)
        soft = np.zeros(data_bits)
        tables = []

        def fill(index):
            table = metric_table(target, self.est, self.entries)
            tables.append(table)
            first = index * GROUP_WINDOWS * WINDOW_BITS
            stop = total if index == len(groups) - 1 else first + GROUP_WINDOWS * WINDOW_BITS
            if stop > first:
                window = np.arange(first, stop)
                metrics = table.branch_metrics(padded[first:stop + 2], blank[first:stop])
                bm2[window] = metrics

        word = 0
        fill(0)
        for index, group in enumerate(groups):
            if index + 1 < len(groups):
                fill(index + 1)
            self._windows(bm2, group, start_state, hard, soft)
            last_bit = group[-1][1] + group[-1][2]
            reliable = (soft != 0) & ~blank[:data_bits]

            # adaptation on the group's data words, with the newest table
            means = tables[-1].means
            usable = lambda k: k >= 4 and reliable[k] and reliable[k - 1] and reliable[k - 2]  # noqa: E731
            while 8 * word + 8 <= last_bit:
                adapt_word(self.entries, means, hard, y, usable, word, control, self.lfsr, self.every_bit)
                self.lfsr.step()
                word += 1

            # transition-shift loop, one update per window; a window's gradient holds the
            # transitions of its words shifted back by one, from word 1 to the last but one
            if control.lts_en:
                for begin, start, count in group:
                    first, stop = max(start - 8, 8), start + count - 8
                    if stop > first:
                        self.est = lts_window(self.est, hard, y, reliable, first, stop, target,
                                              control.lts_shift)
        return hard, np.where(hard == 1, soft, -soft)

    @staticmethod
    def _windows(bm2, windows, start_state, hard, soft):
        batches = {}
        for begin, start, count in windows:
            steps = (start - begin + WINDOW_BITS + sova_float.TAIL_BITS) // 2
            batches.setdefault(steps, []).append((begin, start, count))
        for steps, batch in batches.items():
            first_bit = np.array([w[0] for w in batch])
            starts = np.array([start_state if w[1] == 0 else -1 for w in batch])
            metric, rows = sova_float._forward(bm2, first_bit, steps, starts)
            window_hard, window_soft = sova_float._backward(metric, rows, "two", None)
            for row, (begin, start, count) in enumerate(batch):
                offset = start - begin + 4
                hard[start:start + count] = window_hard[row, offset:offset + count]
                soft[start:start + count] = window_soft[row, offset:offset + count]


# PLAIN VITERBI ON THE SAME SAMPLES


def plain_read(result, readback):
    hard, soft, errors, slips = flt.detect(result, readback)
    return SectorRead(hard, soft, errors, slips)


# LLR QUALITY


def quantize(soft, llr_shift):
    """Reliabilities in metric units onto the 6-bit LLR grid of a given shift."""
    magnitude = np.minimum(31, np.floor(np.abs(soft) * 16.0 / 2**llr_shift))
    return np.where(soft >= 0, magnitude, -magnitude).astype(np.int64)


def mutual_information(bits, llr):
    """Empirical I(X; L) in bits per bit, from the joint histogram of written bit and integer LLR."""
    bits = np.asarray(bits, np.int64)
    llr = np.asarray(llr, np.int64)
    values, index = np.unique(llr, return_inverse=True)
    joint = np.zeros((2, len(values)))
    np.add.at(joint, (bits, index), 1.0)
    joint /= joint.sum()
    px = joint.sum(axis=1, keepdims=True)
    pl = joint.sum(axis=0, keepdims=True)
    nonzero = joint > 0
    return float(np.sum(joint[nonzero] * np.log2(joint[nonzero] / (px @ pl)[nonzero])))


MAGNITUDE_BINS = ((0, 0), (1, 3), (4, 7), (8, 15), (16, 30), (31, 31))


def error_rate_per_bin(bits, llr, bins=MAGNITUDE_BINS):
    """(low, high, bits in the bin, hard errors in the bin) for each magnitude bin of integer LLRs.

    A zero LLR has no sign, so bin 0 counts no errors.
    """
    bits = np.asarray(bits)
    llr = np.asarray(llr)
    return [(low, high, int(np.count_nonzero(inside := (np.abs(llr) >= low) & (np.abs(llr) <= high))),
             int(np.count_nonzero(inside & ((llr > 0) != (bits == 1)) & (llr != 0))))
            for low, high in bins]


# SECTOR RUNS


@dataclass
class Run:
    """Measured sectors of one bank: DDNP and plain Viterbi on the same samples."""

    bits: list = field(default_factory=list)
    ddnp: list = field(default_factory=list)
    plain: list = field(default_factory=list)

    def ber(self, which="ddnp"):
        reads = getattr(self, which)
        return sum(read.errors for read in reads) / max(1, sum(len(bits) for bits in self.bits))

    def llrs(self, which="ddnp", llr_shift=4):
        return np.concatenate(self.bits), np.concatenate([quantize(read.soft, llr_shift) for read in
                                                          getattr(self, which)])


def sector_configs(snr_db, sectors, seed):
    """Channel settings of a run of sectors, each with its own random phase."""
    rng = np.random.default_rng(seed)
    return [replace(channel.ChannelConfig(snr_db=snr_db), phase=float(rng.uniform())) for _ in range(sectors)]


def run_sectors(readbacks, flt_config, control=None, settle=0, reader=None):
    """Read the sectors in order on one bank and keep the ones after the first ``settle``."""
    reader = reader or DdnpReader(flt_config, control)
    run = Run()
    for index, readback in enumerate(readbacks):
        result = reader.front_end(readback)
        ddnp_read = reader.read(readback, result)
        if index < settle:
            continue
        run.bits.append(readback.data_bits)
        run.ddnp.append(ddnp_read)
        run.plain.append(plain_read(result, readback))
    return run, reader
