"""Timing-recovery datapath of one sector, one sample word a cycle, from its specification."""

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "rtl", "gen"))
import swr_itr_taps  # noqa: E402

ONE = 1 << 24
CORDIC_ANGLE = [32768, 19344, 10221, 5188, 2604, 1303, 652, 326, 163, 81]
UNIT_START = 9949
KF = 18274
EXTRAPOLATE = 281
R_PATTERN = (1, 1, -1, -1)
I_PATTERN = (1, -1, -1, 1)
BLOCK_A = (4, 36)
BLOCK_B = (64, 96)
LOAD_BIT = 153
PREAMBLE_BITS = 192
RECIP = [int(math.floor(2**21 / (32 + i + 0.5) + 0.5)) for i in range(32)]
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


def rotate(q, r, i):
    return {0: (r, i), 1: (i, -r), 2: (-r, -i), 3: (-i, r)}[q]


def cordic(x0, y0):
    x, y, th, ux, uy = x0 << 4, y0 << 4, 0, UNIT_START, 0
    m4 = None
    for i in range(10):
        s = 1 if y >= 0 else -1
        x, y = x + s * (y >> i), y - s * (x >> i)
        ux, uy = ux + s * (uy >> i), uy - s * (ux >> i)
        th += s * CORDIC_ANGLE[i]
        if i == 3:
            m4 = x
    return th, m4, ux, uy


def coefficients(block_a, tau30):
    q, x0, y0 = fold(*block_a)
    th, m4, ux, uy = cordic(x0, y0)
    tau16 = tau30 >> 14
    result = {"q": q, "th": th, "m4": m4, "ok": m4 >= (1 << 13)}
    if not result["ok"]:
        return result
    lead = m4.bit_length() - 1
    idx = (m4 >> (lead - 5)) & 31
    product = tau16 * KF * RECIP[idx]
    cf = product >> (lead + 16)
    cfp = (product * EXTRAPOLATE) >> (lead + 23)
    result.update(
        cf=cf,
        wx=(uy * cf) >> 16,
        wy=(ux * cf) >> 16,
        wxp=(uy * cfp) >> 16,
        wyp=(ux * cfp) >> 16,
        tht=(th * tau16) >> 8,
    )
    return result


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
        self.blocks = {}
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

    def block_sums(self, start, stop):
        r = sum(R_PATTERN[k % 4] * self.z[k] for k in range(start, stop))
        i = sum(I_PATTERN[k % 4] * self.z[k] for k in range(start, stop))
        return r, i

    def acquire(self, first_bit, count):
        last = first_bit + count
        if "a" not in self.blocks and last >= BLOCK_A[1]:
            self.blocks["a"] = self.block_sums(*BLOCK_A)
            self.coef = coefficients(self.blocks["a"], self.tau30)
        if "b" not in self.blocks and last >= BLOCK_B[1]:
            self.blocks["b"] = self.block_sums(*BLOCK_B)
            c = self.coef
            if c["ok"]:
                xb, yb = rotate(c["q"], *self.blocks["b"])
                fest = xb * c["wx"] + yb * c["wy"]
                step = xb * c["wxp"] + yb * c["wyp"] + c["tht"]
                self.load = (fest, step)
        # the load lands at the edge after which the next first bit is >= 153
        if not self.loaded and last >= LOAD_BIT:
            self.loaded = True
            self.load_first = last
            if self.acq_kp and self.load is not None:
                fest, step = self.load
                self.d = sat(-step, 27)
                self.set_freq(-fest)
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
