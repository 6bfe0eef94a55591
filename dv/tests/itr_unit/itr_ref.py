"""Timing-recovery datapath of one sector, one sample word a cycle, from its specification."""

import math
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "rtl", "gen"))
import swr_itr_taps  # noqa: E402

ONE = 1 << 24
CORDIC_ANGLE = [32768, 19344, 10221, 5188, 2604, 1303, 652, 326, 163, 81]
KB = [53404, 44014, 37086, 31788, 27623, 25840, 24274, 22887, 21650, 20540, 19538, 18629, 17801, 17044, 16348,
      15707, 15114, 14565, 14054]
R_PATTERN = (1, 1, -1, -1)
WORDS_A = range(2, 5)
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
WINDOW_FIRST = 2
MIN_M = 1 << 14
REFINE_DELAY = 12      # cycles from word U to the one whose edge takes the refinement, in the cycles of push
REFINE_BIT = 168
KN = {n: int(math.floor(2**16 * 6 * 1024 / (4 * math.pi * (n * n - 1)) + 0.5)) for n in range(21, 44)}


def sat(value, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return max(low, min(high, value))


def wrap(value, width):
    return ((value + (1 << (width - 1))) % (1 << width)) - (1 << (width - 1))


def fsat(value, tau30):
    """freq saturates so that tau + freq stays at one sample per bit or more."""
    return max(max(-(1 << 23), (1 << 30) - tau30), min((1 << 23) - 1, value))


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
    return ((8 * word + lane) * step - (1 << 21) + (1 << 15)) % ONE


def block_b_ends(tau30):
    """First and last word of block B, BF and BL."""
    last = ((152 * (tau30 >> 14)) >> 19) - 1
    return max(13, last - 9), last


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
    k = KB[block_b_ends(tau30)[1] - 18]
    gf = (tt * k) >> 20
    gs = (te * k) >> 26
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


def window_end(tau30):
    return ((184 * (tau30 >> 14)) >> 19) - 1


def refined_frequency(s, c, n, tau30):
    """f2 from the window sum s and first moment c (re, im) of n words, or None when m is below 2^14."""
    m = max(abs(s[0]), abs(s[1]))
    if m < MIN_M:
        return None
    r = max(m.bit_length() - 16, 0)
    s_re, s_im = s[0] >> r, s[1] >> r
    c_re, c_im = sat(c[0] >> r, 20), sat(c[1] >> r, 20)
    q = c_im * s_re - c_re * s_im
    mag = s_re * s_re + s_im * s_im
    lead = mag.bit_length() - 1
    p = sat((q * RECIP[(mag >> (lead - 5)) & 31]) >> (lead - 4), 26)
    tau16 = tau30 >> 14
    tt = (tau16 * tau16) >> 16
    return fsat(-((((p * KN[n]) >> 16) * tt) >> 16), tau30)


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
        first, last = block_b_ends(tau30)
        self.words_b = range(first, last + 1)
        self.words_ratio = range(last - 5, last - 1)
        self.block_b_cycle = None
        self.coef = None
        self.load = None
        self.pending = []     # (cycle, d_delta, freq_delta)
        self.cycle = 0
        self.overrun = False
        self.loaded = False
        self.loaded_freq = None
        self.blocks_erased = False
        self.last_word = window_end(tau30)
        self.window = [0, 0]
        self.running = [0, 0]
        self.window_erased = False
        self.refinement = None
        self.bits_before = 0

    def set_freq(self, value):
        self.freq = fsat(value, self.tau30)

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
        self.bits_before = self.bits
        self.raw.append([int(s) for s in samples])
        self.measure(len(self.raw) - 1, erase)
        count = 0
        if self.words >= 2:
            count = self.decide()
        self.apply_pending()
        return count

    def flush(self):
        """The abort or servo word of a close: the waiting word is decided with a zero look-ahead."""
        self.hist = self.hist[8:] + [0] * 8
        self.hist_erase = self.hist_erase[8:] + [0] * 8
        self.words += 1
        self.cycle += 1
        self.bits_before = self.bits
        count = self.decide() if self.words >= 2 else 0
        self.apply_pending()
        return count

    def wait(self, cycles=1):
        """Cycles with no sample word, in which updates still land."""
        for _ in range(cycles):
            self.cycle += 1
            self.bits_before = self.bits
            self.apply_pending()

    def apply_pending(self):
        """Sums the updates that land at this cycle's edge, then saturates D and freq once."""
        d_sum = f_sum = 0
        keep = []
        for cycle, d_delta, f_delta in self.pending:
            if cycle == self.cycle:
                d_sum += d_delta
                f_sum += f_delta
            else:
                keep.append((cycle, d_delta, f_delta))
        self.pending = keep

        # the refinement's D term counts from the first bit of this push's decision
        refinement = self.refinement
        if refinement and refinement["cycle"] == self.cycle and self.loaded_freq is not None:
            delta = refinement["f2"] - self.loaded_freq
            refinement["delta"] = delta
            refinement["first_bit"] = self.bits_before
            refinement["step"] = sat((delta * max(self.bits_before - REFINE_BIT, 0)) >> 6, 27)
            d_sum += refinement["step"]
            f_sum += delta
        self.d = sat(self.d + d_sum, 27)
        self.set_freq(self.freq + f_sum)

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

    def measure(self, word, erase=0):
        """Block A, block B and the refinement's window on the sample words, ahead of the interpolators."""
        if erase and (word in WORDS_A or word in self.words_b):
            self.blocks_erased = True
        if WINDOW_FIRST <= word <= self.last_word:
            self.window_erased |= bool(erase)
            real = imag = 0
            for j, x in enumerate(self.raw[word]):
                p = lane_phase(self.step, word, j) >> 16
                real += x * COS[p]
                imag -= x * SIN[p]
            self.window = [self.window[0] + real, self.window[1] + imag]
            self.running = [self.running[0] + self.window[0], self.running[1] + self.window[1]]
            if word == self.last_word and not self.window_erased:
                n = word - 1
                moment = [wrap((n + 1) * s - 2 * t, 28) for s, t in zip(self.window, self.running)]
                f2 = refined_frequency(self.window, moment, n, self.tau30)
                if f2 is not None:
                    self.refinement = {"cycle": self.cycle + REFINE_DELAY, "f2": f2}
        if word == WORDS_A[-1]:
            self.coef = coefficients(*block_a(self.raw, self.step), self.tau30)
        if word == self.words_b[-1]:
            self.block_b_cycle = self.cycle
            if self.coef["ok"]:
                s_f = s_s = ratio = 0
                for u in self.words_b:
                    word_f = word_s = 0
                    for j, x in enumerate(self.raw[u]):
                        g_f, g_s, g_r = weights(self.coef, self.step, u, j)
                        word_f += x * g_f
                        word_s += x * g_s
                        if u in self.words_ratio:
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

            # the load decision is made in the cycle after the input cycle of its look-ahead word
            self.load_cycle = self.cycle + 1
            assert self.block_b_cycle is not None and self.load_cycle >= self.block_b_cycle + 3, \
                "block B's last word entered fewer than three cycles before the load"
            if self.acq_kp and self.load is not None and not self.blocks_erased:
                freq, delta = self.load
                self.d = sat(delta, 27)
                self.set_freq(freq)
                self.loaded_freq = self.freq
        # preamble loop on the decision's own samples, none when an instant is erased
        if any(self.erase[first_bit:last]):
            return
        if self.loaded and first_bit >= self.load_first and first_bit < PREAMBLE_BITS:
            q = self.coef["q"]
            m = 0
            for k in range(first_bit, min(last, PREAMBLE_BITS)):
                a_k, a_p = R_PATTERN[(k + q) % 4], R_PATTERN[(k - 1 + q) % 4]
                m += self.z[k - 1] * a_k - self.z[k] * a_p
            d_delta = -((m << 14) >> self.acq_kp) if self.acq_kp else 0
            f_delta = -((m << 16) >> self.acq_ki) if self.acq_ki else 0
            self.pending.append((self.cycle + 7, d_delta, f_delta))
