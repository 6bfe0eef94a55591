"""Timing-recovery datapath of one sector, one sample word a cycle, from its specification."""

import math
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "rtl", "gen"))
import swr_itr_taps  # noqa: E402

ONE = 1 << 24
CORDIC_ANGLE = [32768, 19344, 10221, 5188, 2604, 1303, 652, 326, 163, 81]
CF = 53404
R_PATTERN = (1, 1, -1, -1)
WORDS_A = range(2, 5)
WORDS_B = range(13, 19)
WORDS_RATIO = range(13, 17)
LOAD_BIT = 153
PREAMBLE_BITS = 192
RECIP = [int(math.floor(2**21 / (32 + i + 0.5) + 0.5)) for i in range(32)]
RATIO_LOW, RATIO_HIGH = 21, 85
MIN_M2 = 1 << 13
NORM = [(2 * 131072 + 6 * v + 3) // (2 * (6 * v + 3)) for v in range(RATIO_LOW, RATIO_HIGH + 1)]
RECIP_TAU = [int(math.floor(2**16 * 128 / (128 + i + 0.5) + 0.5)) for i in range(128)]
COS = [int(math.copysign(math.floor(abs(127 * math.cos(2 * math.pi * p / 256)) + 0.5),
                         math.cos(2 * math.pi * p / 256))) for p in range(256)]
SIN = [COS[(p - 64) % 256] for p in range(256)]
COEF = swr_itr_taps.table()


def sat(value, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return max(low, min(high, value))


def fold(r, i):
    if r >= abs(i):
        return 0, r, i
    if i >= abs(r):
        return 1, i, -r
    if -r >= abs(i):
        return 2, -r, -i
    return 3, -i, r


def cordic(x, y):
    th = 0
    for i in range(10):
        s = 1 if y >= 0 else -1
        x, y = x + s * (y >> i), y - s * (x >> i)
        th += s * CORDIC_ANGLE[i]
    return th


def reference_step(tau30):
    """Reference frequency, 1 / (4 tau) in 2^-24 cycle per sample."""
    tau16 = tau30 >> 14
    r0 = RECIP_TAU[(tau30 >> 23) & 127]
    e = (tau16 * r0) >> 14
    r1 = (r0 * ((1 << 19) - e)) >> 17
    return r1 << 5


def lane_phase(step, word, lane):
    return ((8 * word + lane) * step - (1 << 21)) % ONE


def block_a(words, step):
    r = i = 0
    for u in WORDS_A:
        for j, x in enumerate(words[u]):
            p = lane_phase(step, u, j) >> 16
            r += x * COS[p]
            i -= x * SIN[p]
    return r, i


def coefficients(r_a, i_a, tau30):
    tau16 = tau30 >> 14
    q, x0, y0 = fold(r_a, i_a)
    th = cordic(x0, y0)
    ra, ia = r_a >> 7, i_a >> 7
    m2 = ra * ra + ia * ia
    result = {"q": q, "th": th, "m2": m2, "ok": m2 >= MIN_M2, "ra": ra, "ia": ia}
    if not result["ok"]:
        return result
    lead = m2.bit_length() - 1
    rt = RECIP[(m2 >> (lead - 5)) & 31]
    tt = (tau16 * tau16) >> 16
    te = 160 * tt - ((55 * tau16) >> 1)
    gf = (tt * CF) >> 20
    gs = (te * CF) >> 26
    scaled = {}
    for name, gain in (("f", gf), ("s", gs)):
        scaled[name] = ((((ra * gain) >> 4) * rt) >> 12, (((ia * gain) >> 4) * rt) >> 12)
    scaled["r"] = ((ra * rt) >> 4, (ia * rt) >> 4)
    result.update(lead=lead, scaled=scaled, tht=(th * tau16) >> 8)
    return result


def weights(c, step, word, lane):
    """Frequency, step and in-phase weights of one sample of block B."""
    p = lane_phase(step, word, lane) >> 16
    shift = c["lead"] - 3
    rf, i_f = c["scaled"]["f"]
    rs, i_s = c["scaled"]["s"]
    rr, ir = c["scaled"]["r"]
    g_f = -(SIN[p] * rf + COS[p] * i_f) >> shift
    g_s = -(SIN[p] * rs + COS[p] * i_s) >> shift
    g_r = (COS[p] * rr - SIN[p] * ir) >> (shift - 4)
    return g_f, g_s, g_r


def normalization(ratio):
    v = min(max(ratio >> 21, RATIO_LOW), RATIO_HIGH)
    return NORM[v - RATIO_LOW]


def interpolate(hist, base, phase):
    acc = sum(COEF[phase][i] * hist[base - 2 + i + 8] for i in range(6))
    return sat((acc + 512) >> 10, 8)


class Itr:
    """One sector from a zero-phase start, one sample word per cycle."""

    def __init__(self, tau30, acq_kp=0, acq_ki=0, loop_delay=8, freq_delay=3):
        self.tau30 = tau30
        self.acq_kp, self.acq_ki = acq_kp, acq_ki
        self.p = 0
        self.d = 0
        self.freq = 0
        self.tau_n = tau30 >> 6
        self.jt = [j * self.tau_n for j in range(9)]
        self.hist = [0] * 24
        self.hist_erase = [0] * 24
        self.erase = []
        self.words = 0
        self.bits = 0
        self.z = []
        self.positions = []   # instant positions, in 2^-24 sample from sample 0
        self.raw = []
        self.step = reference_step(tau30)
        self.coef = None
        self.load = None
        self.pending = []     # (cycle, d_delta, freq_delta)
        self.cycle = 0
        self.overrun = False
        self.loaded = False

    def set_freq(self, value):
        """freq saturates so that tau + freq stays at one sample per bit or more."""
        low = max(-(1 << 23), (1 << 30) - self.tau30)
        self.freq = max(low, min((1 << 23) - 1, value))

    def adjust(self, d_delta=0, f_delta=0):
        """A loop update that lands at the edge before the next decision."""
        self.d = sat(self.d + d_delta, 27)
        self.set_freq(self.freq + f_delta)

    def push(self, samples, erase=0):
        """Enter one sample word; returns the number of instants decided."""
        self.hist = self.hist[8:] + [int(s) for s in samples]
        self.hist_erase = self.hist_erase[8:] + [(erase >> lane) & 1 for lane in range(8)]
        self.words += 1
        self.cycle += 1
        self.raw.append([int(s) for s in samples])
        self.measure(len(self.raw) - 1)
        count = 0
        if self.words >= 2:
            count = self.decide()
        self.apply_pending()
        return count

    def apply_pending(self):
        keep = []
        for cycle, d_delta, f_delta in self.pending:
            if cycle == self.cycle:
                self.d = sat(self.d + d_delta, 27)
                self.set_freq(self.freq + f_delta)
            else:
                keep.append((cycle, d_delta, f_delta))
        self.pending = keep

    def decide(self):
        t = [self.p + self.d + self.jt[j] for j in range(9)]
        due = sum(1 for value in t if value < 8 * ONE)
        count = min(due, 8)
        base_word = (self.words - 2) * 8
        first_bit = self.bits
        for j in range(count):
            base, phase = t[j] >> 24, (t[j] >> 18) & 63
            self.z.append(interpolate(self.hist, base, phase))
            self.erase.append(self.hist_erase[base + 8] | self.hist_erase[base + 9])
            self.positions.append(base_word * ONE + t[j])
        self.bits += count
        self.p = t[count] - 8 * ONE
        if self.p < -ONE:
            self.overrun = True
        self.d = 0
        self.jt = [j * self.tau_n for j in range(9)]
        self.tau_n = (self.tau30 + self.freq) >> 6
        self.acquire(first_bit, count)
        return count

    def measure(self, word):
        """Block A and block B on the sample words, ahead of the interpolators."""
        if word == WORDS_A[-1]:
            self.coef = coefficients(*block_a(self.raw, self.step), self.tau30)
        if word == WORDS_B[-1] and self.coef["ok"]:
            s_f = s_s = ratio = 0
            for u in WORDS_B:
                word_f = word_s = 0
                for j, x in enumerate(self.raw[u]):
                    g_f, g_s, g_r = weights(self.coef, self.step, u, j)
                    word_f += x * g_f
                    word_s += x * g_s
                    if u in WORDS_RATIO:
                        ratio += x * g_r
                s_f += word_f >> 4
                s_s += word_s >> 4
            norm = normalization(ratio)
            self.ratio = ratio
            self.load = ((-norm * s_f) >> 5, ((-norm * s_s) >> 5) - self.coef["tht"])

    def acquire(self, first_bit, count):
        last = first_bit + count
        # the load lands at the edge after which the next first bit is >= 153
        if not self.loaded and last >= LOAD_BIT:
            self.loaded = True
            self.load_first = last
            if self.acq_kp and self.load is not None:
                freq, delta = self.load
                self.d = sat(delta, 27)
                self.set_freq(freq)
        # preamble loop on the decision's own samples
        if self.loaded and first_bit >= self.load_first and first_bit < PREAMBLE_BITS:
            q = self.coef["q"]
            m = 0
            for k in range(first_bit, min(last, PREAMBLE_BITS)):
                a_k, a_p = R_PATTERN[(k + q) % 4], R_PATTERN[(k - 1 + q) % 4]
                m += self.z[k - 1] * a_k - self.z[k] * a_p
            d_delta = -((m << 14) >> self.acq_kp) if self.acq_kp else 0
            f_delta = -((m << 16) >> self.acq_ki) if self.acq_ki else 0
            self.pending.append((self.cycle + 7, d_delta, f_delta))
